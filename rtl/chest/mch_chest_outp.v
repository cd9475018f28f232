// Output pass: each corrected data bin reads H from its burst's blocks (one word per
// four bins), raises the snapshot for symbol j+2 from the value read and forms the
// pilot delta. The stored value comes back a fixed time after the take and waits in
// the Hr queue until the beat reaches it in the taking stages. Beats then wait in a
// hold queue until the delta of the next pilot is known, and the release side
// interpolates between the two deltas, updates H and sends Y, H and the noise
// variances. The updated word is written back after its fourth bin; a read wins the
// port and the write waits one cycle in a buffer. The per-burst state is kept by the
// burst's first channel-store block, which the unit gives with every bin.
module mch_chest_outp (
    clk,
    rst_n,
    outp_cy_valid,
    outp_cy_ready,
    outp_cy_data,
    outp_cy_bin,
    outp_cy_class,
    outp_cy_first,
    outp_cy_last,
    outp_cy_tag,
    outp_cy_base,
    outp_term_req,
    outp_term_tag,
    outp_term_ack,
    outp_parity_of_ctx,
    outp_init_valid,
    outp_init_slot,
    outp_slot_nlog2,
    outp_slot_df,
    outp_slot_period,
    outp_slot_pattern,
    outp_slot_rho,
    outp_slot_shift,
    outp_slot_nv,
    outp_slot_tset,
    outp_slot_mask,
    outp_slot_mod,
    outp_slot_scale,
    outp_h_en,
    outp_h_we,
    outp_h_slot,
    outp_h_addr,
    outp_h_wdata,
    outp_h_rdata,
    outp_pn_set,
    outp_pn_addr,
    outp_pn_data,
    outp_snap_next,
    outp_snap_valid,
    outp_snap_bank,
    outp_snap_slot,
    outp_snap_odd,
    outp_snap_idx,
    outp_snap_data,
    outp_sdone_valid,
    outp_sdone_ctx,
    outp_sdone_sym,
    outp_end_valid,
    outp_end_slot,
    outp_out_valid,
    outp_out_ready,
    outp_out_y,
    outp_out_h,
    outp_out_nv,
    outp_out_class,
    outp_out_bin,
    outp_out_first,
    outp_out_last,
    outp_out_tag,
    outp_out_mask,
    outp_out_mod,
    outp_out_scale
);

  `include "mch_all.vh"
  `include "mch_chest.vh"
  `include "mch_track.vh"

  input wire clk;
  input wire rst_n;
  input wire outp_cy_valid;
  output wire outp_cy_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] outp_cy_data;
  input wire [MCH_BIN_W-1:0] outp_cy_bin;
  input wire [MCH_CLASS_W-1:0] outp_cy_class;
  input wire outp_cy_first;
  input wire outp_cy_last;
  input wire [MCH_TAG_W-1:0] outp_cy_tag;
  input wire [MCH_CHEST_BLK_W-1:0] outp_cy_base;
  input wire outp_term_req;
  input wire [MCH_TAG_W-1:0] outp_term_tag;
  output wire outp_term_ack;
  input wire [MCH_CTX_NUM-1:0] outp_parity_of_ctx;
  input wire outp_init_valid;
  input wire [MCH_CHEST_BLK_W-1:0] outp_init_slot;
  input wire [MCH_CHEST_BLOCKS*MCH_NLOG2_W-1:0] outp_slot_nlog2;
  input wire [MCH_CHEST_BLOCKS*MCH_CHEST_DF_W-1:0] outp_slot_df;
  input wire [MCH_CHEST_BLOCKS*MCH_DESC_PPERIOD_W-1:0] outp_slot_period;
  input wire [MCH_CHEST_BLOCKS*MCH_CHEST_PAT_NUM*MCH_PAT_W-1:0] outp_slot_pattern;
  input wire [MCH_CHEST_BLOCKS*MCH_CHEST_RHO_W-1:0] outp_slot_rho;
  input wire [MCH_CHEST_BLOCKS*MCH_CHEST_SHIFT_W-1:0] outp_slot_shift;
  input wire [MCH_CHEST_BLOCKS*MCH_CHAINS*MCH_NV_W-1:0] outp_slot_nv;
  input wire [MCH_CTX_NUM-1:0] outp_slot_tset;
  input wire [MCH_CHEST_BLOCKS*MCH_CHAINS-1:0] outp_slot_mask;
  input wire [MCH_CHEST_BLOCKS*MCH_CHEST_MOD_W-1:0] outp_slot_mod;
  input wire [MCH_CHEST_BLOCKS*MCH_CHEST_SCALE_W-1:0] outp_slot_scale;
  output wire outp_h_en;
  output wire outp_h_we;
  output wire [MCH_CHEST_BLK_W-1:0] outp_h_slot;
  output wire [MCH_CHEST_STORE_AW-1:0] outp_h_addr;
  output wire [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] outp_h_wdata;
  input wire [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] outp_h_rdata;
  output wire outp_pn_set;
  output wire [MCH_TBL_PN_AW-1:0] outp_pn_addr;
  input wire [MCH_TBL_PN_DW-1:0] outp_pn_data;
  output wire outp_snap_next;
  output reg outp_snap_valid;
  output reg outp_snap_bank;
  output reg [MCH_CHEST_BLK_W-1:0] outp_snap_slot;
  output reg outp_snap_odd;
  output reg [MCH_LATTICE_W-1:0] outp_snap_idx;
  output reg [MCH_CHAINS*MCH_CPLX_W-1:0] outp_snap_data;
  output wire outp_sdone_valid;
  output wire [MCH_CTX_W-1:0] outp_sdone_ctx;
  output wire [MCH_SYM_W-1:0] outp_sdone_sym;
  output wire outp_end_valid;
  output wire [MCH_CHEST_BLK_W-1:0] outp_end_slot;
  output wire outp_out_valid;
  input wire outp_out_ready;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] outp_out_y;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] outp_out_h;
  output wire [MCH_CHAINS*MCH_NV_W-1:0] outp_out_nv;
  output wire [MCH_CLASS_W-1:0] outp_out_class;
  output wire [MCH_BIN_W-1:0] outp_out_bin;
  output wire outp_out_first;
  output wire outp_out_last;
  output wire [MCH_TAG_W-1:0] outp_out_tag;
  output wire [MCH_CHAINS-1:0] outp_out_mask;
  output wire [MCH_CHEST_MOD_W-1:0] outp_out_mod;
  output wire [MCH_CHEST_SCALE_W-1:0] outp_out_scale;

  localparam integer STAGES = MCH_CHEST_TAKE_STAGES;
  localparam integer HR_STAGE = MCH_CHEST_HR_STAGE;
  localparam integer PN_STAGE = 2;
  localparam integer PN_CARRY = HR_STAGE - PN_STAGE;
  localparam integer PICK_D = MCH_CHEST_STORE_LAT;
  localparam integer YP_W = MCH_FFT_W + 1;
  localparam integer PR_W = YP_W + MCH_CHEST_RHO_W + 1;
  localparam integer D_W = MCH_CHEST_DELTA_W;
  localparam signed [PR_W-1:0] RND_P = {{(PR_W - 14) {1'b0}}, 1'b1, 13'd0};
  localparam signed [D_W-1:0] D_MAX = 17'sh0FFFF;
  localparam signed [D_W-1:0] D_MIN = -17'sh10000;

  integer c;
  integer st;

  // Per-block state padded to every block code, so that a read by block number
  // stays inside its vector. The codes past the last block read zero.
  localparam integer BLOCK_CODES = 1 << MCH_CHEST_BLK_W;
  localparam integer BLOCK_PAD = BLOCK_CODES - MCH_CHEST_BLOCKS;
  wire [BLOCK_CODES*MCH_NLOG2_W-1:0] nlog2_all = {
    {(BLOCK_PAD * MCH_NLOG2_W) {1'b0}}, outp_slot_nlog2
  };
  wire [BLOCK_CODES*MCH_CHEST_DF_W-1:0] df_all = {
    {(BLOCK_PAD * MCH_CHEST_DF_W) {1'b0}}, outp_slot_df
  };
  wire [BLOCK_CODES*MCH_DESC_PPERIOD_W-1:0] period_all = {
    {(BLOCK_PAD * MCH_DESC_PPERIOD_W) {1'b0}}, outp_slot_period
  };
  wire [BLOCK_CODES*MCH_CHEST_PAT_NUM*MCH_PAT_W-1:0] pattern_all = {
    {(BLOCK_PAD * MCH_CHEST_PAT_NUM * MCH_PAT_W) {1'b0}}, outp_slot_pattern
  };
  wire [BLOCK_CODES*MCH_CHEST_RHO_W-1:0] rho_all = {
    {(BLOCK_PAD * MCH_CHEST_RHO_W) {1'b0}}, outp_slot_rho
  };
  wire [BLOCK_CODES*MCH_CHEST_SHIFT_W-1:0] shift_all = {
    {(BLOCK_PAD * MCH_CHEST_SHIFT_W) {1'b0}}, outp_slot_shift
  };
  wire [BLOCK_CODES*MCH_CHAINS*MCH_NV_W-1:0] nv_all = {
    {(BLOCK_PAD * MCH_CHAINS * MCH_NV_W) {1'b0}}, outp_slot_nv
  };
  wire [BLOCK_CODES*MCH_CHAINS-1:0] mask_all = {{(BLOCK_PAD * MCH_CHAINS) {1'b0}}, outp_slot_mask};
  wire [BLOCK_CODES*MCH_CHEST_MOD_W-1:0] mod_all = {
    {(BLOCK_PAD * MCH_CHEST_MOD_W) {1'b0}}, outp_slot_mod
  };
  wire [BLOCK_CODES*MCH_CHEST_SCALE_W-1:0] scale_all = {
    {(BLOCK_PAD * MCH_CHEST_SCALE_W) {1'b0}}, outp_slot_scale
  };

  // taking side, stage 0 to 9
  reg vld_q[0:STAGES-1];
  reg bad_q[0:STAGES-1];
  reg [MCH_CHEST_BLK_W-1:0] slot_q[0:STAGES-1];
  reg [MCH_CHAINS*MCH_CPLX_W-1:0] y_q[0:STAGES-1];
  reg [MCH_BIN_W-1:0] bin_q[0:STAGES-1];
  reg [MCH_CLASS_W-1:0] cls_q[0:STAGES-1];
  reg first_q[0:STAGES-1];
  reg last_q[0:STAGES-1];
  reg [MCH_TAG_W-1:0] tag_q[0:STAGES-1];
  reg term_q[0:STAGES-1];

  wire hq_full;
  wire advance = ~vld_q[STAGES-1] | ~hq_full;

  // beat entering stage 0
  wire in_bad = outp_cy_tag[MCH_TAG_BAD_BIT];
  wire [MCH_CTX_W-1:0] in_ctx = outp_cy_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W];
  wire [MCH_CTX_CODES-1:0] parity_codes = {
    {(MCH_CTX_CODES - MCH_CTX_NUM) {1'b0}}, outp_parity_of_ctx
  };
  wire [MCH_CTX_CODES-1:0] tset_codes = {{(MCH_CTX_CODES - MCH_CTX_NUM) {1'b0}}, outp_slot_tset};
  wire in_parity = parity_codes[in_ctx];
  wire [MCH_CHEST_BLK_W-1:0] in_slot = outp_cy_base;
  wire term_take = rst_n & advance & outp_term_req;
  wire cy_take = outp_cy_ready & outp_cy_valid;

  assign outp_cy_ready = rst_n & advance & ~outp_term_req;
  assign outp_term_ack = term_take;

  // lattice position and pattern pointer
  reg [MCH_CHEST_DF_W-1:0] lat_mod_q;
  reg [MCH_CHEST_IDX_W-1:0] lat_div_q;
  reg [3:0] pat_ptr_q[0:MCH_CHEST_BLOCKS-1];
  wire [BLOCK_CODES*4-1:0] pat_ptr_all;

  genvar pb;
  generate
    for (pb = 0; pb < BLOCK_CODES; pb = pb + 1) begin : g_pat_ptr
      if (pb < MCH_CHEST_BLOCKS) begin : g_block
        assign pat_ptr_all[pb*4+:4] = pat_ptr_q[pb];
      end else begin : g_no_block
        assign pat_ptr_all[pb*4+:4] = 4'd0;
      end
    end
  endgenerate

  // The spacing is taken from a register loaded at every take, so that the port's
  // context lookup ends at a flop. A symbol's first bin never wraps (Df is at
  // least 8), and every later bin sees the spacing of its own burst.
  reg [MCH_CHEST_DF_W-1:0] lat_df_q;
  wire [MCH_CHEST_DF_W-1:0] in_df = df_all[in_slot*MCH_CHEST_DF_W+:MCH_CHEST_DF_W];
  wire [MCH_CHEST_DF_W-1:0] mod_now = outp_cy_first ? {MCH_CHEST_DF_W{1'b0}} : lat_mod_q;
  wire [MCH_CHEST_IDX_W-1:0] div_now = outp_cy_first ? {MCH_CHEST_IDX_W{1'b0}} : lat_div_q;
  wire lat_wrap = ~outp_cy_first & (lat_mod_q + 1'b1 == lat_df_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_df_q  <= {MCH_CHEST_DF_W{1'b0}};
      lat_mod_q <= {MCH_CHEST_DF_W{1'b0}};
      lat_div_q <= {MCH_CHEST_IDX_W{1'b0}};
    end else if (cy_take) begin
      lat_df_q <= in_df;
      if (lat_wrap) begin
        lat_mod_q <= {MCH_CHEST_DF_W{1'b0}};
        lat_div_q <= div_now + 1'b1;
      end else begin
        lat_mod_q <= mod_now + 1'b1;
        lat_div_q <= div_now;
      end
    end
  end

  // RAM and PN reads at stage 0
  wire rd_word = cy_take & ~in_bad & (outp_cy_bin[1:0] == 2'b00);
  reg wb_pend_q;
  reg [MCH_CHEST_BLK_W-1:0] wb_slot_q;
  reg [MCH_CHEST_STORE_AW-1:0] wb_addr_q;

  assign outp_h_en   = rd_word | wb_pend_q;
  assign outp_h_we   = ~rd_word;
  assign outp_h_slot = rd_word ? in_slot : wb_slot_q;
  assign outp_h_addr = rd_word ? outp_cy_bin[MCH_BIN_W-1:2] : wb_addr_q;

  // The PN read is registered at the take and held until the next take, so the
  // table's word stays in place for a beat that waits in the taking stages.
  reg pn_set_q;
  reg [MCH_TBL_PN_AW-1:0] pn_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_set_q  <= 1'b0;
      pn_addr_q <= {MCH_TBL_PN_AW{1'b0}};
    end else if (cy_take) begin
      pn_set_q  <= tset_codes[in_ctx];
      pn_addr_q <= outp_cy_bin[MCH_BIN_W-1:5];
    end
  end

  assign outp_pn_set  = pn_set_q;
  assign outp_pn_addr = pn_addr_q;

  // pipeline shift
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (st = 0; st < STAGES; st = st + 1) begin
        vld_q[st]   <= 1'b0;
        bad_q[st]   <= 1'b0;
        slot_q[st]  <= {MCH_CHEST_BLK_W{1'b0}};
        first_q[st] <= 1'b0;
        last_q[st]  <= 1'b0;
        term_q[st]  <= 1'b0;
        cls_q[st]   <= {MCH_CLASS_W{1'b0}};
        bin_q[st]   <= {MCH_BIN_W{1'b0}};
        tag_q[st]   <= {MCH_TAG_W{1'b0}};
      end
    end else if (advance) begin
      vld_q[0]   <= cy_take | term_take;
      bad_q[0]   <= term_take | in_bad;
      // a terminator holds no block, and nothing reads its burst state
      slot_q[0]  <= term_take ? {MCH_CHEST_BLK_W{1'b0}} : in_slot;
      first_q[0] <= term_take | outp_cy_first;
      last_q[0]  <= term_take | outp_cy_last;
      term_q[0]  <= term_take;
      cls_q[0]   <= term_take ? MCH_CLASS_NULL : outp_cy_class;
      bin_q[0]   <= term_take ? {MCH_BIN_W{1'b0}} : outp_cy_bin;
      tag_q[0]   <= term_take ? outp_term_tag : outp_cy_tag;
      for (st = 1; st < STAGES; st = st + 1) begin
        vld_q[st]   <= vld_q[st-1];
        bad_q[st]   <= bad_q[st-1];
        slot_q[st]  <= slot_q[st-1];
        first_q[st] <= first_q[st-1];
        last_q[st]  <= last_q[st-1];
        term_q[st]  <= term_q[st-1];
        cls_q[st]   <= cls_q[st-1];
        bin_q[st]   <= bin_q[st-1];
        tag_q[st]   <= tag_q[st-1];
      end
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      y_q[0] <= term_take ? {(MCH_CHAINS * MCH_CPLX_W) {1'b0}} : outp_cy_data;
      for (st = 1; st < STAGES; st = st + 1) begin
        y_q[st] <= y_q[st-1];
      end
    end
  end

  // PN capture at stage 2. The table address moves only when a bin of another word is
  // taken, and at most two bins follow bin 32m before it leaves stage 2, so each bin takes
  // its PN bit there and carries it down to the pilot products.
  reg [MCH_TBL_PN_DW-1:0] pn_q;
  reg [PN_CARRY-1:0] pn_bits_q;
  wire cap_pn = advance & vld_q[PN_STAGE] & ~bad_q[PN_STAGE] & (bin_q[PN_STAGE][4:0] == 5'd0);
  wire [MCH_TBL_PN_DW-1:0] pn_now = cap_pn ? outp_pn_data : pn_q;

  always @(posedge clk) begin
    if (cap_pn) begin
      pn_q <= outp_pn_data;
    end
    if (advance) begin
      pn_bits_q <= {pn_bits_q[PN_CARRY-2:0], pn_now[bin_q[PN_STAGE][4:0]]};
    end
  end

  // Hr queue. Every beat or terminator entering stage 0 picks its lane off the store's
  // output exactly PICK_D cycles later, whatever the stalls, because the word stays there
  // until the next read returns. A beat takes its value when it leaves stage HR_STAGE,
  // which is at least one cycle after the pick.
  localparam integer HRQ_DEPTH = MCH_CHEST_HRQ_DEPTH;
  localparam integer HRQ_AW = MCH_CHEST_HRQ_AW;
  reg [PICK_D-1:0] pick_vld_q;
  reg [1:0] pick_lane_q[0:PICK_D-1];
  reg [MCH_CHAINS*MCH_CPLX_W-1:0] hrq_mem[0:HRQ_DEPTH-1];
  reg [HRQ_AW:0] hrq_wr_q;
  reg [HRQ_AW:0] hrq_rd_q;
  reg [MCH_CHAINS*MCH_CPLX_W-1:0] pick_value;
  wire hrq_push = pick_vld_q[PICK_D-1];
  wire hrq_pop = advance & vld_q[HR_STAGE];
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] hrq_head = hrq_mem[hrq_rd_q[HRQ_AW-1:0]];

  always @(*) begin
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin
      pick_value[c*MCH_CPLX_W+:MCH_CPLX_W] =
          outp_h_rdata[c*MCH_CHEST_WORD_W+pick_lane_q[PICK_D-1]*MCH_CPLX_W+:MCH_CPLX_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_vld_q <= {PICK_D{1'b0}};
      for (st = 0; st < PICK_D; st = st + 1) begin
        pick_lane_q[st] <= 2'd0;
      end
      hrq_wr_q <= {(HRQ_AW + 1) {1'b0}};
      hrq_rd_q <= {(HRQ_AW + 1) {1'b0}};
    end else begin
      pick_vld_q <= {pick_vld_q[PICK_D-2:0], cy_take | term_take};
      pick_lane_q[0] <= outp_cy_bin[1:0];
      for (st = 1; st < PICK_D; st = st + 1) begin
        pick_lane_q[st] <= pick_lane_q[st-1];
      end
      if (hrq_push) begin
        hrq_wr_q <= hrq_wr_q + 1'b1;
      end
      if (hrq_pop) begin
        hrq_rd_q <= hrq_rd_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (hrq_push) begin
      hrq_mem[hrq_wr_q[HRQ_AW-1:0]] <= pick_value;
    end
  end

  // stage 7: stored H and pilot products
  reg [MCH_CPLX_W-1:0] hr_s7[0:MCH_CHAINS-1];
  reg signed [PR_W-1:0] pre_s7[0:MCH_CHAINS-1];
  reg signed [PR_W-1:0] pim_s7[0:MCH_CHAINS-1];
  reg pn_s7;
  reg [MCH_CHEST_RHO_W-1:0] rho_s6;
  wire signed [MCH_CHEST_RHO_W:0] rho_s = {1'b0, rho_s6};
  wire signed [YP_W-1:0] y6_re[0:MCH_CHAINS-1];
  wire signed [YP_W-1:0] y6_im[0:MCH_CHAINS-1];

  genvar pc;
  generate
    for (pc = 0; pc < MCH_CHAINS; pc = pc + 1) begin : g_sign
      assign y6_re[pc] = {
        y_q[HR_STAGE][pc*MCH_CPLX_W+MCH_FFT_W-1], y_q[HR_STAGE][pc*MCH_CPLX_W+:MCH_FFT_W]
      };
      assign y6_im[pc] = {
        y_q[HR_STAGE][pc*MCH_CPLX_W+MCH_CPLX_W-1], y_q[HR_STAGE][pc*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W]
      };
    end
  endgenerate

  // The burst's entry is looked up a stage early, so that the 24-way select does
  // not sit in front of the multipliers. An entry is written only before its
  // burst's first bin arrives.
  always @(posedge clk) begin
    if (advance) begin
      rho_s6 <= rho_all[slot_q[HR_STAGE-1]*MCH_CHEST_RHO_W+:MCH_CHEST_RHO_W];
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      pn_s7 <= pn_bits_q[PN_CARRY-1];
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        hr_s7[c]  <= bad_q[HR_STAGE] ? {MCH_CPLX_W{1'b0}} : hrq_head[c*MCH_CPLX_W+:MCH_CPLX_W];
        pre_s7[c] <= y6_re[c] * rho_s;
        pim_s7[c] <= y6_im[c] * rho_s;
      end
    end
  end

  // Snapshot for symbol j+2, from the value read. It runs beside the stalling
  // pipeline and takes the Hr queue's pick, so every write of a symbol ends seven
  // cycles after its last beat was taken, whatever the output backpressure.
  //
  // A beat's block comes from chest_cy_tag, a unit port with a full input delay,
  // so the take only registers it, and the pattern lookup runs a cycle later. The
  // pattern pointer steps a cycle late too, so a beat still sees the pointer
  // before its own step.
  reg sn_cand_q;
  reg [MCH_CHEST_DF_W-1:0] sn_mod_q;
  reg pp_step_q;
  reg [PICK_D-2:0] sn_vld_q;
  reg [PICK_D-1:0] sn_bank_q;
  reg [MCH_CHEST_BLK_W-1:0] sn_slot_q[0:PICK_D-1];
  reg [PICK_D-1:0] sn_odd_q;
  reg [MCH_LATTICE_W-1:0] sn_idx_q[0:PICK_D-1];
  wire [MCH_CHEST_PAT_NUM*MCH_PAT_W-1:0] sn_pattern = pattern_all[sn_slot_q[0]*MCH_CHEST_PAT_NUM*MCH_PAT_W+:MCH_CHEST_PAT_NUM*MCH_PAT_W];
  wire [MCH_PAT_W-1:0] sn_offset = sn_pattern[pat_ptr_all[sn_slot_q[0]*4+:4]*MCH_PAT_W+:MCH_PAT_W];
  wire sn_hit = sn_cand_q & (sn_mod_q == {1'b0, sn_offset});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_cand_q <= 1'b0;
      sn_mod_q  <= {MCH_CHEST_DF_W{1'b0}};
      pp_step_q <= 1'b0;
      sn_vld_q  <= {(PICK_D - 1) {1'b0}};
      sn_bank_q <= {PICK_D{1'b0}};
      sn_odd_q  <= {PICK_D{1'b0}};
      for (st = 0; st < PICK_D; st = st + 1) begin
        sn_slot_q[st] <= {MCH_CHEST_BLK_W{1'b0}};
        sn_idx_q[st]  <= {MCH_LATTICE_W{1'b0}};
      end
    end else begin
      sn_cand_q <= cy_take & ~in_bad & (outp_cy_class != MCH_CLASS_NULL);
      sn_mod_q <= mod_now;
      pp_step_q <= cy_take & outp_cy_last & ~in_bad;
      sn_vld_q <= {sn_vld_q[PICK_D-3:0], sn_hit};
      sn_bank_q <= {sn_bank_q[PICK_D-2:0], in_parity};
      sn_odd_q <= {sn_odd_q[PICK_D-2:0], outp_cy_tag[MCH_TAG_SYM_LSB]};
      sn_slot_q[0] <= in_slot;
      sn_idx_q[0] <= div_now[MCH_LATTICE_W-1:0];
      for (st = 1; st < PICK_D; st = st + 1) begin
        sn_slot_q[st] <= sn_slot_q[st-1];
        sn_idx_q[st]  <= sn_idx_q[st-1];
      end
    end
  end

  assign outp_snap_next = sn_vld_q[PICK_D-2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outp_snap_valid <= 1'b0;
      outp_snap_bank  <= 1'b0;
      outp_snap_slot  <= {MCH_CHEST_BLK_W{1'b0}};
      outp_snap_odd   <= 1'b0;
      outp_snap_idx   <= {MCH_LATTICE_W{1'b0}};
    end else begin
      outp_snap_valid <= outp_snap_next;
      outp_snap_bank  <= sn_bank_q[PICK_D-1];
      outp_snap_slot  <= sn_slot_q[PICK_D-1];
      outp_snap_odd   <= sn_odd_q[PICK_D-1];
      outp_snap_idx   <= sn_idx_q[PICK_D-1];
    end
  end

  always @(posedge clk) begin
    outp_snap_data <= pick_value;
  end

  // Snapshots done for symbol j + 2: the last write of symbol j leaves seven
  // cycles after its last beat was taken, so the notice, registered once more at
  // the unit's port, follows one cycle later, whatever the output backpressure.
  localparam integer SDONE_D = PICK_D + 1;
  localparam [MCH_SYM_W-1:0] SYM_AHEAD = 12'd2;
  reg [  SDONE_D-1:0] sd_vld_q;
  reg [MCH_CTX_W-1:0] sd_ctx_q [0:SDONE_D-1];
  reg [MCH_SYM_W-1:0] sd_sym_q [0:SDONE_D-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_vld_q <= {SDONE_D{1'b0}};
      for (st = 0; st < SDONE_D; st = st + 1) begin
        sd_ctx_q[st] <= {MCH_CTX_W{1'b0}};
        sd_sym_q[st] <= {MCH_SYM_W{1'b0}};
      end
    end else begin
      sd_vld_q <= {sd_vld_q[SDONE_D-2:0], cy_take & outp_cy_last & ~in_bad};
      sd_ctx_q[0] <= in_ctx;
      sd_sym_q[0] <= outp_cy_tag[MCH_TAG_SYM_LSB+:MCH_SYM_W] + SYM_AHEAD;
      for (st = 1; st < SDONE_D; st = st + 1) begin
        sd_ctx_q[st] <= sd_ctx_q[st-1];
        sd_sym_q[st] <= sd_sym_q[st-1];
      end
    end
  end

  assign outp_sdone_valid = sd_vld_q[SDONE_D-1];
  assign outp_sdone_ctx   = sd_ctx_q[SDONE_D-1];
  assign outp_sdone_sym   = sd_sym_q[SDONE_D-1];

  // stage 8: signed and rounded pilot estimate
  function signed [D_W-1:0] sat_delta;
    input signed [D_W+2:0] value;
    begin
      if (value > $signed({{3{1'b0}}, D_MAX})) begin
        sat_delta = D_MAX;
      end else if (value < $signed({{3{1'b1}}, D_MIN})) begin
        sat_delta = D_MIN;
      end else begin
        sat_delta = value[D_W-1:0];
      end
    end
  endfunction

  function signed [D_W+2:0] sat_ext;
    input signed [D_W-1:0] value;
    begin
      sat_ext = {{3{value[D_W-1]}}, value};
    end
  endfunction

  function signed [D_W+2:0] hr_ext;
    input [MCH_FFT_W-1:0] value;
    begin
      hr_ext = {{(D_W + 3 - MCH_FFT_W) {value[MCH_FFT_W-1]}}, value};
    end
  endfunction

  // A negative pilot sign takes -x + r as ~x + r + 1, so one adder rounds and negates.
  wire [PR_W-1:0] rnd_add = pn_s7 ? (RND_P + 1'b1) : RND_P;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PR_W-1:0] pre_rnd[0:MCH_CHAINS-1];
  wire signed [PR_W-1:0] pim_rnd[0:MCH_CHAINS-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [D_W+2:0] hp_re[0:MCH_CHAINS-1];
  wire signed [D_W+2:0] hp_im[0:MCH_CHAINS-1];
  reg [MCH_CPLX_W-1:0] hr_s8[0:MCH_CHAINS-1];
  reg signed [D_W-1:0] hpre_s8[0:MCH_CHAINS-1];
  reg signed [D_W-1:0] hpim_s8[0:MCH_CHAINS-1];

  genvar ch;
  generate
    for (ch = 0; ch < MCH_CHAINS; ch = ch + 1) begin : g_delta
      assign pre_rnd[ch] = (pn_s7 ? ~pre_s7[ch] : pre_s7[ch]) + rnd_add;
      assign pim_rnd[ch] = (pn_s7 ? ~pim_s7[ch] : pim_s7[ch]) + rnd_add;
      assign hp_re[ch] = {{(D_W + 3 - (PR_W - 14)) {pre_rnd[ch][PR_W-1]}}, pre_rnd[ch][PR_W-1:14]};
      assign hp_im[ch] = {{(D_W + 3 - (PR_W - 14)) {pim_rnd[ch][PR_W-1]}}, pim_rnd[ch][PR_W-1:14]};
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        hr_s8[c]   <= hr_s7[c];
        hpre_s8[c] <= sat_delta(hp_re[c]);
        hpim_s8[c] <= sat_delta(hp_im[c]);
      end
    end
  end

  // stage 9: pilot delta
  reg [MCH_CPLX_W-1:0] hr_s9[0:MCH_CHAINS-1];
  reg signed [D_W-1:0] dre_s9[0:MCH_CHAINS-1];
  reg signed [D_W-1:0] dim_s9[0:MCH_CHAINS-1];
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] hr_pack_s9;

  genvar hc;
  generate
    for (hc = 0; hc < MCH_CHAINS; hc = hc + 1) begin : g_hr_pack
      assign hr_pack_s9[hc*MCH_CPLX_W+:MCH_CPLX_W] = hr_s9[hc];
    end
  endgenerate

  always @(posedge clk) begin
    if (advance) begin
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        hr_s9[c]  <= hr_s8[c];
        dre_s9[c] <= sat_delta(sat_ext(hpre_s8[c]) - hr_ext(hr_s8[c][MCH_FFT_W-1:0]));
        dim_s9[c] <= sat_delta(sat_ext(hpim_s8[c]) - hr_ext(hr_s8[c][MCH_CPLX_W-1:MCH_FFT_W]));
      end
    end
  end

  // hold queue and release side
  wire push = advance & vld_q[STAGES-1];
  wire wb_push;
  wire [MCH_CHEST_BLK_W-1:0] wb_push_slot;
  wire [MCH_CHEST_STORE_AW-1:0] wb_push_addr;
  wire [2*MCH_CHAINS*D_W-1:0] delta_s9;

  genvar dc;
  generate
    for (dc = 0; dc < MCH_CHAINS; dc = dc + 1) begin : g_delta_pack
      assign delta_s9[2*dc*D_W+:D_W] = dre_s9[dc];
      assign delta_s9[(2*dc+1)*D_W+:D_W] = dim_s9[dc];
    end
  endgenerate

  mch_chest_release u_release (
      .clk(clk),
      .rst_n(rst_n),
      .rel_push(push),
      .rel_y(y_q[STAGES-1]),
      .rel_hr(hr_pack_s9),
      .rel_class(cls_q[STAGES-1]),
      .rel_bin(bin_q[STAGES-1]),
      .rel_first(first_q[STAGES-1]),
      .rel_last(last_q[STAGES-1]),
      .rel_bad(bad_q[STAGES-1]),
      .rel_term(term_q[STAGES-1]),
      .rel_tag(tag_q[STAGES-1]),
      .rel_slot(slot_q[STAGES-1]),
      .rel_delta(delta_s9),
      .rel_full(hq_full),
      .rel_nlog2_all(nlog2_all),
      .rel_df_all(df_all),
      .rel_shift_all(shift_all),
      .rel_nv_all(nv_all),
      .rel_mask_all(mask_all),
      .rel_mod_all(mod_all),
      .rel_scale_all(scale_all),
      .rel_wb_push(wb_push),
      .rel_wb_slot(wb_push_slot),
      .rel_wb_addr(wb_push_addr),
      .rel_wb_data(outp_h_wdata),
      .rel_end_valid(outp_end_valid),
      .rel_end_slot(outp_end_slot),
      .rel_out_valid(outp_out_valid),
      .rel_out_ready(outp_out_ready),
      .rel_out_y(outp_out_y),
      .rel_out_h(outp_out_h),
      .rel_out_nv(outp_out_nv),
      .rel_out_class(outp_out_class),
      .rel_out_bin(outp_out_bin),
      .rel_out_first(outp_out_first),
      .rel_out_last(outp_out_last),
      .rel_out_tag(outp_out_tag),
      .rel_out_mask(outp_out_mask),
      .rel_out_mod(outp_out_mod),
      .rel_out_scale(outp_out_scale)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_pend_q <= 1'b0;
      wb_slot_q <= {MCH_CHEST_BLK_W{1'b0}};
      wb_addr_q <= {MCH_CHEST_STORE_AW{1'b0}};
      for (st = 0; st < MCH_CHEST_BLOCKS; st = st + 1) begin
        pat_ptr_q[st] <= 4'd0;
      end
    end else begin
      if (wb_pend_q & ~rd_word) begin
        wb_pend_q <= 1'b0;
      end
      if (wb_push) begin
        wb_pend_q <= 1'b1;
        wb_slot_q <= wb_push_slot;
        wb_addr_q <= wb_push_addr;
      end
      if (pp_step_q) begin
        if ({1'b0, pat_ptr_all[sn_slot_q[0]*4+:4]} + 5'd1 == period_all[sn_slot_q[0]*MCH_DESC_PPERIOD_W+:MCH_DESC_PPERIOD_W]) begin
          pat_ptr_q[sn_slot_q[0]] <= 4'd0;
        end else begin
          pat_ptr_q[sn_slot_q[0]] <= pat_ptr_all[sn_slot_q[0]*4+:4] + 4'd1;
        end
      end
      if (outp_init_valid) begin
        pat_ptr_q[outp_init_slot] <= (period_all[outp_init_slot*MCH_DESC_PPERIOD_W+:MCH_DESC_PPERIOD_W] > 5'd2) ? 4'd2 : 4'd0;
      end
    end
  end

endmodule
