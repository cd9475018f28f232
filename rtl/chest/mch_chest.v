// Channel estimator: stores the full-band preamble and, once g is known, runs the
// channel pass as two sweeps, the first measuring the timing slope and the second
// smoothing with that ramp removed, then reports fine timing and noise and serves
// the data symbols' output passes. The channel store is allocated by size in
// blocks of 512 bins taken in ring order, and a full-band preamble waits only
// while too few blocks are free.
module mch_chest (
    clk,
    rst_n,
    chest_in_take,
    chest_in_ready,
    chest_in_data,
    chest_in_bin,
    chest_in_first,
    chest_in_last,
    chest_in_tag,
    chest_g_valid,
    chest_g_ctx,
    chest_g,
    chest_grid_rd_en,
    chest_grid_rd_addr,
    chest_grid_rd_data,
    chest_grid_release,
    chest_x1_set,
    chest_x1_addr,
    chest_x1_data,
    chest_x2_set,
    chest_x2_addr,
    chest_x2_data,
    chest_pn_set,
    chest_pn_addr,
    chest_pn_data,
    chest_pat_set,
    chest_pat_addr,
    chest_pat_data,
    chest_rec_req,
    chest_rec_ctx,
    chest_rec_grant,
    chest_rec_valid,
    chest_rec_data,
    chest_go_valid,
    chest_go_ctx,
    chest_fine_valid,
    chest_fine_ctx,
    chest_fine_delta,
    chest_snap_valid,
    chest_snap_bank,
    chest_snap_base,
    chest_snap_odd,
    chest_snap_idx,
    chest_snap_data,
    chest_sdone_valid,
    chest_sdone_ctx,
    chest_sdone_sym,
    chest_sdone_base,
    chest_cy_valid,
    chest_cy_ready,
    chest_cy_data,
    chest_cy_bin,
    chest_cy_class,
    chest_cy_first,
    chest_cy_last,
    chest_cy_tag,
    chest_out_valid,
    chest_out_ready,
    chest_out_y,
    chest_out_h,
    chest_out_nv,
    chest_out_class,
    chest_out_bin,
    chest_out_first,
    chest_out_last,
    chest_out_tag,
    chest_out_mask,
    chest_out_mod,
    chest_out_scale,
    chest_res_valid,
    chest_res_ctx,
    chest_res_fine,
    chest_res_nv,
    chest_res_flags
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  input wire clk;
  input wire rst_n;
  input wire chest_in_take;
  output wire chest_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_in_data;
  input wire [MCH_BIN_W-1:0] chest_in_bin;
  input wire chest_in_first;
  input wire chest_in_last;
  input wire [MCH_TAG_W-1:0] chest_in_tag;
  input wire chest_g_valid;
  input wire [MCH_CTX_W-1:0] chest_g_ctx;
  input wire [MCH_G_W-1:0] chest_g;
  output wire chest_grid_rd_en;
  output wire [MCH_GRID_W-1:0] chest_grid_rd_addr;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_grid_rd_data;
  output reg chest_grid_release;
  output wire chest_x1_set;
  output wire [MCH_TBL_X1_AW-1:0] chest_x1_addr;
  input wire [MCH_QPSK_W-1:0] chest_x1_data;
  output wire chest_x2_set;
  output wire [MCH_TBL_X2_AW-1:0] chest_x2_addr;
  input wire [MCH_TBL_X2_DW-1:0] chest_x2_data;
  output wire chest_pn_set;
  output wire [MCH_TBL_PN_AW-1:0] chest_pn_addr;
  input wire [MCH_TBL_PN_DW-1:0] chest_pn_data;
  output wire chest_pat_set;
  output wire [MCH_TBL_PAT_AW-1:0] chest_pat_addr;
  input wire [MCH_PAT_W-1:0] chest_pat_data;
  output wire chest_rec_req;
  output wire [MCH_CTX_W-1:0] chest_rec_ctx;
  input wire chest_rec_grant;
  input wire chest_rec_valid;
  // only the fields of the copy below are kept
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCH_CTX_REC_W-1:0] chest_rec_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg chest_go_valid;
  output reg [MCH_CTX_W-1:0] chest_go_ctx;
  output reg chest_fine_valid;
  output reg [MCH_CTX_W-1:0] chest_fine_ctx;
  output reg [MCH_SHIFT_W-1:0] chest_fine_delta;
  output wire chest_snap_valid;
  output wire chest_snap_bank;
  output wire [MCH_CHEST_BLOCK_W-1:0] chest_snap_base;
  output wire chest_snap_odd;
  output wire [MCH_LATTICE_W-1:0] chest_snap_idx;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_snap_data;
  output reg chest_sdone_valid;
  output reg [MCH_CTX_W-1:0] chest_sdone_ctx;
  output reg [MCH_SYM_W-1:0] chest_sdone_sym;
  output reg [MCH_CHEST_BLOCK_W-1:0] chest_sdone_base;
  input wire chest_cy_valid;
  output wire chest_cy_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_cy_data;
  input wire [MCH_BIN_W-1:0] chest_cy_bin;
  input wire [MCH_CLASS_W-1:0] chest_cy_class;
  input wire chest_cy_first;
  input wire chest_cy_last;
  input wire [MCH_TAG_W-1:0] chest_cy_tag;
  output wire chest_out_valid;
  input wire chest_out_ready;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_out_y;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_out_h;
  output wire [MCH_CHAINS*MCH_NV_W-1:0] chest_out_nv;
  output wire [MCH_CLASS_W-1:0] chest_out_class;
  output wire [MCH_BIN_W-1:0] chest_out_bin;
  output wire chest_out_first;
  output wire chest_out_last;
  output wire [MCH_TAG_W-1:0] chest_out_tag;
  output wire [MCH_CHAINS-1:0] chest_out_mask;
  output wire [MCH_CHEST_MOD_W-1:0] chest_out_mod;
  output wire [MCH_CHEST_SCALE_W-1:0] chest_out_scale;
  output reg chest_res_valid;
  output reg [MCH_CTX_W-1:0] chest_res_ctx;
  output reg [MCH_FINE_W-1:0] chest_res_fine;
  output reg [MCH_CHAINS*MCH_NV_W-1:0] chest_res_nv;
  output reg [MCH_FLAGS_W-1:0] chest_res_flags;

  localparam integer DESC = MCH_CTX_DESC_LSB;
  localparam integer SHD = MCH_CTX_SHD_LSB;
  localparam [2:0] BS_IDLE = 3'd0;
  localparam [2:0] BS_KICK = 3'd1;
  localparam [2:0] BS_SLOPE = 3'd2;
  localparam [2:0] BS_ANGLE = 3'd3;
  localparam [2:0] BS_TAPS = 3'd4;
  localparam [2:0] BS_SMOOTH = 3'd5;
  localparam [2:0] BS_NOISE = 3'd6;

  integer c;

  // Input skid of two entries. Everything below works on its head, which is the offered beat
  // itself while the skid is empty, so chest_in_ready comes from a register and no input port
  // reaches it. A first beat that must wait stays at the head.
  localparam integer SkidW = MCH_TAG_W + 2 + MCH_BIN_W + MCH_CHAINS * MCH_CPLX_W;
  reg skid_head_valid_q;
  reg skid_spare_valid_q;
  reg [SkidW-1:0] skid_head_q;
  reg [SkidW-1:0] skid_spare_q;
  wire [SkidW-1:0] port_beat = {
    chest_in_tag, chest_in_first, chest_in_last, chest_in_bin, chest_in_data
  };
  wire [SkidW-1:0] head_beat = skid_head_valid_q ? skid_head_q : port_beat;
  wire head_valid = skid_head_valid_q | chest_in_take;
  wire head_wait;
  wire head_use = head_valid & ~head_wait;
  wire [MCH_TAG_W-1:0] head_tag;
  wire head_first;
  wire head_last;
  wire [MCH_BIN_W-1:0] head_bin;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] head_data;

  assign {head_tag, head_first, head_last, head_bin, head_data} = head_beat;
  assign chest_in_ready = rst_n & ~skid_spare_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_head_valid_q  <= 1'b0;
      skid_spare_valid_q <= 1'b0;
    end else if (head_use) begin
      skid_head_valid_q  <= skid_spare_valid_q | (skid_head_valid_q & chest_in_take);
      skid_spare_valid_q <= 1'b0;
    end else if (chest_in_take) begin
      skid_head_valid_q  <= 1'b1;
      skid_spare_valid_q <= skid_head_valid_q;
    end
  end

  always @(posedge clk) begin
    if ((~skid_head_valid_q | head_use) & (skid_spare_valid_q | chest_in_take)) begin
      skid_head_q <= skid_spare_valid_q ? skid_spare_q : port_beat;
    end
    if (chest_in_take & ~skid_spare_valid_q) begin
      skid_spare_q <= port_beat;
    end
  end

  // beat decode
  wire [MCH_CTX_W-1:0] in_ctx = head_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W];
  wire [MCH_KIND_W-1:0] in_kind = head_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W];
  wire in_bad = head_tag[MCH_TAG_BAD_BIT];
  wire in_agc = head_tag[MCH_TAG_AGC_BIT];
  wire in_short = (in_kind == MCH_KIND_SHORT);
  wire in_full = (in_kind == MCH_KIND_FULL);

  // burst and block state
  reg parity_q;
  reg [MCH_CTX_NUM-1:0] parity_of_ctx_q;
  reg [MCH_CTX_NUM*MCH_CHEST_BLK_W-1:0] base_of_ctx_q;
  reg [MCH_CHEST_BLK_W-1:0] alloc_q;
  reg [MCH_CHEST_BLK_W:0] free_q;
  reg y_busy_q;
  reg term_pend_q;
  reg [MCH_TAG_W-1:0] term_tag_q;
  reg [MCH_CHEST_BLK_W:0] out_count_q;

  reg next_parity_q;
  reg next_agc_q;

  wire short_first = head_use & in_short & head_first;
  wire full_first = head_use & in_full & head_first & ~in_bad;
  wire full_last = head_use & in_full & head_last & ~in_bad;
  wire bad_end = head_use & (in_short | in_full) & in_bad & head_last;

  // blocks a burst of size 2^n takes: one up to 512 bins, N/512 above
  function [MCH_CHEST_BLK_W:0] blocks_of;
    input [MCH_NLOG2_W-1:0] nlog2;
    begin
      blocks_of = (nlog2 <= MCH_CHEST_BLK_LOG2) ? 1 : ({{MCH_CHEST_BLK_W{1'b0}}, 1'b1} << (nlog2 - MCH_CHEST_BLK_LOG2));
    end
  endfunction

  wire [MCH_NLOG2_W-1:0] in_nlog2_tag = head_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W];
  wire [MCH_CHEST_BLK_W:0] in_blocks = blocks_of(in_nlog2_tag);
  wire blocks_short = (free_q < in_blocks);

  // burst fields: one copy of the record, taken at the SHORT window and used from the FULL one
  localparam integer CopyNlog2 = 0;
  localparam integer CopyCp = CopyNlog2 + MCH_NLOG2_W;
  localparam integer CopyUsed = CopyCp + MCH_CP_W;
  localparam integer CopyMask = CopyUsed + MCH_USED_W;
  localparam integer CopyTset = CopyMask + MCH_CHAINS;
  localparam integer CopyDf = CopyTset + 1;
  localparam integer CopyPeriod = CopyDf + MCH_CHEST_DF_W;
  localparam integer CopyThresh = CopyPeriod + MCH_DESC_PPERIOD_W;
  localparam integer CopyC1 = CopyThresh + MCH_BIN_W;
  localparam integer CopyC2 = CopyC1 + MCH_CHEST_TAP_W;
  localparam integer CopyC3 = CopyC2 + MCH_CHEST_TAP_W;
  localparam integer CopyShift = CopyC3 + MCH_CHEST_TAP_W;
  localparam integer CopyBoost = CopyShift + MCH_CHEST_SHIFT_W;
  localparam integer CopyMod = CopyBoost + MCH_CHEST_RHO_W;
  localparam integer CopyScale = CopyMod + MCH_CHEST_MOD_W;
  localparam integer CopyW = CopyScale + MCH_CHEST_SCALE_W;

  wire [CopyW-1:0] copy_fields;
  wire [CopyW-1:0] nrec;
  wire copy_ready;
  wire copy_full;

  assign copy_fields[CopyNlog2+:MCH_NLOG2_W] = chest_rec_data[DESC+MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W];
  assign copy_fields[CopyCp+:MCH_CP_W] = chest_rec_data[DESC+MCH_DESC_CP_LSB+:MCH_CP_W];
  assign copy_fields[CopyUsed+:MCH_USED_W] = chest_rec_data[DESC+MCH_DESC_USED_LSB+:MCH_USED_W];
  assign copy_fields[CopyMask+:MCH_CHAINS] = chest_rec_data[DESC+MCH_DESC_CHAINS_LSB+:MCH_CHAINS];
  assign copy_fields[CopyTset] = chest_rec_data[DESC+MCH_DESC_TSET_BIT];
  assign copy_fields[CopyDf+:MCH_CHEST_DF_W] = chest_rec_data[DESC+MCH_DESC_PSPACE_LSB+:MCH_CHEST_DF_W];
  assign copy_fields[CopyPeriod+:MCH_DESC_PPERIOD_W] =
      chest_rec_data[DESC+MCH_DESC_PPERIOD_LSB+:MCH_DESC_PPERIOD_W];
  assign copy_fields[CopyThresh+:MCH_BIN_W] = chest_rec_data[SHD+MCH_CHEST_THRESH_LSB+:MCH_BIN_W];
  assign copy_fields[CopyC1+:MCH_CHEST_TAP_W] = chest_rec_data[SHD+MCH_CHEST_C1_LSB+:MCH_CHEST_TAP_W];
  assign copy_fields[CopyC2+:MCH_CHEST_TAP_W] = chest_rec_data[SHD+MCH_CHEST_C2_LSB+:MCH_CHEST_TAP_W];
  assign copy_fields[CopyC3+:MCH_CHEST_TAP_W] = chest_rec_data[SHD+MCH_CHEST_C3_LSB+:MCH_CHEST_TAP_W];
  assign copy_fields[CopyShift+:MCH_CHEST_SHIFT_W] =
      chest_rec_data[SHD+MCH_CHEST_UPDATE_LSB+:MCH_CHEST_SHIFT_W];
  assign copy_fields[CopyBoost+:MCH_CHEST_RHO_W] = chest_rec_data[SHD+MCH_CHEST_BOOST_LSB+:MCH_CHEST_RHO_W];
  assign copy_fields[CopyMod+:MCH_CHEST_MOD_W] = chest_rec_data[DESC+MCH_DESC_MOD_LSB+:MCH_CHEST_MOD_W];
  assign copy_fields[CopyScale+:MCH_CHEST_SCALE_W] =
      chest_rec_data[SHD+MCH_CHEST_SCALE_LSB+:MCH_CHEST_SCALE_W];

  // A SHORT window whose burst never reached its FULL window leaves its copy, and the next SHORT
  // window drops it as it takes its own.
  mch_rec_client #(
      .DEPTH  (1),
      .FIELD_W(CopyW)
  ) u_copy (
      .clk(clk),
      .rst_n(rst_n),
      .rec_take(short_first),
      .rec_take_ctx(in_ctx),
      .rec_req(chest_rec_req),
      .rec_ctx(chest_rec_ctx),
      .rec_grant(chest_rec_grant),
      .rec_valid(chest_rec_valid),
      .rec_fields(copy_fields),
      .rec_ready(copy_ready),
      .rec_head(nrec),
      .rec_pop(full_first | (short_first & copy_full)),
      .rec_full(copy_full),
      // the burst's slot is known from its beats, and the queue of one never waits
      /* verilator lint_off PINCONNECTEMPTY */
      .rec_head_ctx(),
      .rec_empty(),
      .rec_pending()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign head_wait = (in_short & head_first & term_pend_q) |
      (in_full & head_first & (blocks_short | y_busy_q | term_pend_q | ~copy_ready));

  // active burst, taken over at its full-band preamble
  reg [MCH_CTX_W-1:0] act_ctx_q;
  reg [MCH_CHEST_BLK_W-1:0] act_base_q;
  reg act_parity_q;
  reg act_short_ok_q;
  reg act_full_agc_q;
  reg act_stored_q;
  reg act_have_g_q;
  reg [MCH_G_W-1:0] act_g_q;
  reg [MCH_NLOG2_W-1:0] act_nlog2_q;
  reg [MCH_CP_W-1:0] act_cp_q;
  reg [MCH_USED_W-1:0] act_used_q;
  reg [MCH_CHAINS-1:0] act_mask_q;
  reg act_tset_q;
  reg [MCH_CHEST_DF_W-1:0] act_df_q;
  reg [MCH_DESC_PPERIOD_W-1:0] act_period_q;
  reg [MCH_BIN_W-1:0] act_thresh_q;
  reg [MCH_CHEST_TAP_W-1:0] act_c1_q;
  reg [MCH_CHEST_TAP_W-1:0] act_c2_q;
  reg [MCH_CHEST_TAP_W-1:0] act_c3_q;
  reg [MCH_CHEST_SHIFT_W-1:0] act_shift_q;
  reg [MCH_CHEST_RHO_W-1:0] act_boost_q;
  reg [MCH_CHEST_MOD_W-1:0] act_mod_q;
  reg [MCH_CHEST_SCALE_W-1:0] act_scale_q;
  reg [2:0] bstate_q;


  // Per-burst state read by the output pass, kept by the burst's first channel-store block: a
  // burst holds its blocks until its last output bin, so no two live bursts share an entry.
  reg [MCH_CHEST_BLOCKS*MCH_NLOG2_W-1:0] slot_nlog2_q;
  reg [MCH_CHEST_BLOCKS*MCH_CHEST_DF_W-1:0] slot_df_q;
  reg [MCH_CHEST_BLOCKS*MCH_DESC_PPERIOD_W-1:0] slot_period_q;
  reg [MCH_CHEST_BLOCKS*MCH_CHEST_PAT_NUM*MCH_PAT_W-1:0] slot_pattern_q;
  reg [MCH_CHEST_BLOCKS*MCH_CHEST_RHO_W-1:0] slot_rho_q;
  reg [MCH_CHEST_BLOCKS*MCH_CHEST_SHIFT_W-1:0] slot_shift_q;
  reg [MCH_CHEST_BLOCKS*MCH_CHAINS*MCH_NV_W-1:0] slot_nv_q;
  // The table set stays per context: the PN read address leaves the unit in the bin's own cycle,
  // and a lookup through the base block would put two selects on that path.
  reg [MCH_CTX_NUM-1:0] slot_tset_q;
  reg [MCH_CHEST_BLOCKS*MCH_CHAINS-1:0] slot_mask_q;
  reg [MCH_CHEST_BLOCKS*MCH_CHEST_MOD_W-1:0] slot_mod_q;
  reg [MCH_CHEST_BLOCKS*MCH_CHEST_SCALE_W-1:0] slot_scale_q;

  // setup, pass and fine timing
  wire setup_done;
  wire setup_k_done;
  wire signed [MCH_CHEST_W0_W-1:0] tap_c0;
  wire signed [MCH_CHEST_RTAP_W-1:0] tap_a1;
  wire signed [MCH_CHEST_RTAP_W-1:0] tap_a2;
  wire signed [MCH_CHEST_RTAP_W-1:0] tap_a3;
  wire signed [MCH_CHEST_RTAP_W-1:0] tap_b1;
  wire signed [MCH_CHEST_RTAP_W-1:0] tap_b2;
  wire signed [MCH_CHEST_RTAP_W-1:0] tap_b3;
  wire signed [MCH_CHEST_K_W-1:0] rot_kr;
  wire signed [MCH_CHEST_K_W-1:0] rot_ki;
  wire [MCH_CHEST_RHO_W-1:0] setup_rho;
  wire [3*MCH_CHEST_DF_W-1:0] lat_mod;
  wire [3*MCH_CHEST_IDX_W-1:0] lat_div;
  wire [MCH_CHEST_PAT_NUM*MCH_PAT_W-1:0] pattern;
  reg setup_start_q;
  reg g_start_q;
  reg pass_start_q;
  reg pass_smooth_q;
  reg cordic_start_q;
  reg taps_start_q;
  reg noise_start_q;
  wire setup_t_done;
  wire [MCH_CHEST_VQ_W-1:0] setup_vq;
  wire [MCH_CHEST_COUNT_W-1:0] inner_count;
  wire [MCH_CHEST_ANGLE_W-1:0] cordic_angle;
  wire noise_done;
  wire [MCH_CHAINS*MCH_NV_W-1:0] noise_nv;
  wire pass_busy;
  wire pass_done;
  wire [MCH_CHAINS*MCH_CHEST_NVACC_W-1:0] nv_acc;
  wire signed [MCH_CHEST_T_W-1:0] slope_re;
  wire signed [MCH_CHEST_T_W-1:0] slope_im;
  wire cordic_done;
  wire [MCH_FINE_W-1:0] cordic_fine;
  wire cordic_shift;
  wire [MCH_SHIFT_W-1:0] cordic_delta;
  wire result_now = (bstate_q == BS_NOISE) & noise_done;

  // output pass
  wire outp_term_ack;
  wire outp_end_valid;
  wire [MCH_CHEST_BLK_W-1:0] outp_end_slot;
  // sizes padded to every block code, so that the ended block's read stays inside
  wire [(1<<MCH_CHEST_BLK_W)*MCH_NLOG2_W-1:0] nlog2_all = {
    {(((1 << MCH_CHEST_BLK_W) - MCH_CHEST_BLOCKS) * MCH_NLOG2_W) {1'b0}}, slot_nlog2_q
  };
  wire [MCH_CHEST_BLK_W:0] end_blocks = blocks_of(
      nlog2_all[outp_end_slot*MCH_NLOG2_W+:MCH_NLOG2_W]
  );
  wire [MCH_CHEST_BLK_W:0] take_blocks = full_first ? in_blocks : {(MCH_CHEST_BLK_W + 1) {1'b0}};
  wire [MCH_CHEST_BLK_W:0] give_blocks = outp_end_valid ? end_blocks : {(MCH_CHEST_BLK_W + 1) {1'b0}};
  wire [MCH_CHEST_BLK_W:0] alloc_sum = {1'b0, alloc_q} + in_blocks;
  // the wrapped pointer stays below 24, so its top bit is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_CHEST_BLK_W:0] alloc_wrap = (alloc_sum >= MCH_CHEST_BLOCKS_ALL) ? (alloc_sum - MCH_CHEST_BLOCKS_ALL) : alloc_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg outp_init_q;

  // A burst still in its channel pass has not ended its output either.
  wire term_req = term_pend_q & ~y_busy_q & (out_count_q == {(MCH_CHEST_BLK_W + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      parity_of_ctx_q <= {MCH_CTX_NUM{1'b0}};
      base_of_ctx_q <= {(MCH_CTX_NUM * MCH_CHEST_BLK_W) {1'b0}};
      alloc_q <= {MCH_CHEST_BLK_W{1'b0}};
      free_q <= MCH_CHEST_BLOCKS_ALL;
      y_busy_q <= 1'b0;
      term_pend_q <= 1'b0;
      term_tag_q <= {MCH_TAG_W{1'b0}};
      out_count_q <= {(MCH_CHEST_BLK_W + 1) {1'b0}};
      next_parity_q <= 1'b0;
      next_agc_q <= 1'b0;
    end else begin
      if (short_first) begin
        next_parity_q <= parity_q;
        next_agc_q <= in_agc;
        parity_q <= ~parity_q;
        parity_of_ctx_q[in_ctx] <= parity_q;
      end

      // Blocks are taken in ring order at the FULL window and freed in burst
      // order, so the free ones always follow the allocation pointer.
      if (full_first) begin
        y_busy_q <= 1'b1;
        base_of_ctx_q[in_ctx*MCH_CHEST_BLK_W+:MCH_CHEST_BLK_W] <= alloc_q;
        alloc_q <= alloc_wrap[MCH_CHEST_BLK_W-1:0];
      end
      free_q <= free_q - take_blocks + give_blocks;

      if (bad_end) begin
        term_pend_q <= 1'b1;
        term_tag_q  <= head_tag;
      end

      if (outp_term_ack) begin
        term_pend_q <= 1'b0;
      end

      if (result_now & ~outp_end_valid) begin
        out_count_q <= out_count_q + 1'b1;
      end else if (outp_end_valid & ~result_now) begin
        out_count_q <= out_count_q - 1'b1;
      end

      if (result_now) begin
        y_busy_q <= 1'b0;
      end
    end
  end

  // active burst registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_ctx_q <= {MCH_CTX_W{1'b0}};
      act_base_q <= {MCH_CHEST_BLK_W{1'b0}};
      act_parity_q <= 1'b0;
      act_short_ok_q <= 1'b0;
      act_full_agc_q <= 1'b0;
      act_stored_q <= 1'b0;
      act_have_g_q <= 1'b0;
      act_g_q <= {MCH_G_W{1'b0}};
      act_nlog2_q <= 4'd8;
      act_cp_q <= {MCH_CP_W{1'b0}};
      act_used_q <= {MCH_USED_W{1'b0}};
      act_mask_q <= {MCH_CHAINS{1'b0}};
      act_tset_q <= 1'b0;
      act_df_q <= {MCH_CHEST_DF_W{1'b0}};
      act_period_q <= {MCH_DESC_PPERIOD_W{1'b0}};
      act_thresh_q <= {MCH_BIN_W{1'b0}};
      act_c1_q <= {MCH_CHEST_TAP_W{1'b0}};
      act_c2_q <= {MCH_CHEST_TAP_W{1'b0}};
      act_c3_q <= {MCH_CHEST_TAP_W{1'b0}};
      act_shift_q <= {MCH_CHEST_SHIFT_W{1'b0}};
      act_boost_q <= {MCH_CHEST_RHO_W{1'b0}};
      act_mod_q <= {MCH_CHEST_MOD_W{1'b0}};
      act_scale_q <= {MCH_CHEST_SCALE_W{1'b0}};
      setup_start_q <= 1'b0;
    end else begin
      setup_start_q <= full_first;
      if (full_first) begin
        act_ctx_q <= in_ctx;
        act_base_q <= alloc_q;
        act_parity_q <= next_parity_q;
        act_short_ok_q <= ~next_agc_q;
        act_full_agc_q <= in_agc;
        act_stored_q <= 1'b0;
        act_have_g_q <= 1'b0;
        act_nlog2_q <= nrec[CopyNlog2+:MCH_NLOG2_W];
        act_cp_q <= nrec[CopyCp+:MCH_CP_W];
        act_used_q <= nrec[CopyUsed+:MCH_USED_W];
        act_mask_q <= nrec[CopyMask+:MCH_CHAINS];
        act_tset_q <= nrec[CopyTset];
        act_df_q <= nrec[CopyDf+:MCH_CHEST_DF_W];
        act_period_q <= nrec[CopyPeriod+:MCH_DESC_PPERIOD_W];
        act_thresh_q <= nrec[CopyThresh+:MCH_BIN_W];
        act_c1_q <= nrec[CopyC1+:MCH_CHEST_TAP_W];
        act_c2_q <= nrec[CopyC2+:MCH_CHEST_TAP_W];
        act_c3_q <= nrec[CopyC3+:MCH_CHEST_TAP_W];
        act_shift_q <= nrec[CopyShift+:MCH_CHEST_SHIFT_W];
        act_boost_q <= nrec[CopyBoost+:MCH_CHEST_RHO_W];
        act_mod_q <= nrec[CopyMod+:MCH_CHEST_MOD_W];
        act_scale_q <= nrec[CopyScale+:MCH_CHEST_SCALE_W];
      end
      if (full_last) begin
        act_stored_q <= 1'b1;
      end
      if (chest_g_valid && (chest_g_ctx == act_ctx_q) && y_busy_q && !act_have_g_q) begin
        act_have_g_q <= 1'b1;
        act_g_q <= chest_g;
      end
    end
  end

  // preamble store write, four beats a word
  reg [1:0] beat_q;
  reg [MCH_CHEST_WORD_W-1:0] coll_q[0:MCH_CHAINS-1];
  wire full_beat = head_use & in_full & ~in_bad;
  wire [3:0] in_nlog2 = head_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W];
  wire [3:0] beat_lane_shift = in_nlog2 - MCH_CHEST_QUARTER_LOG2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_BIN_W-1:0] beat_lane_full = head_bin >> beat_lane_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] beat_lane = beat_lane_full[1:0];
  wire [MCH_CHEST_STORE_AW-1:0] beat_qmask = (10'd1 << beat_lane_shift) - 10'd1;
  wire [MCH_CHEST_STORE_AW-1:0] beat_addr = head_bin[MCH_CHEST_STORE_AW-1:0] & beat_qmask;
  wire y_wr = full_beat & (beat_q == 2'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 2'd0;
    end else if (full_beat) begin
      beat_q <= head_first ? 2'd1 : beat_q + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (full_beat) begin
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        coll_q[c][beat_lane*MCH_CPLX_W+:MCH_CPLX_W] <= head_data[c*MCH_CPLX_W+:MCH_CPLX_W];
      end
    end
  end

  wire pass_y_rd_en;
  wire [MCH_CHEST_STORE_AW-1:0] pass_y_rd_addr;
  wire [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] y_rdata;

  // A word is written in the cycle after its last beat, from the collected lanes and a write
  // request that each pair of chains keeps a copy of, so no logic of the FFT beat reaches the
  // macro pins. The eight macros sit together, and the pass's read address comes from a register.
  genvar pair;
  generate
    for (pair = 0; pair < MCH_CHAINS / 2; pair = pair + 1) begin : g_ystore
      reg y_wr_q;
      reg [MCH_CHEST_STORE_AW-1:0] y_wr_addr_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          y_wr_q <= 1'b0;
        end else begin
          y_wr_q <= y_wr;
        end
      end

      always @(posedge clk) begin
        if (y_wr) begin
          y_wr_addr_q <= beat_addr;
        end
      end

      mch_ram_sp #(
          .DEPTH(MCH_CHEST_STORE_DEPTH),
          .WIDTH(2 * MCH_CHEST_WORD_W),
          .AW(MCH_CHEST_STORE_AW),
          .WIDE(1)
      ) u_ystore (
          .clk(clk),
          .ram_en(y_wr_q | pass_y_rd_en),
          .ram_we(y_wr_q),
          .ram_addr(y_wr_q ? y_wr_addr_q : pass_y_rd_addr),
          .ram_wdata({coll_q[2*pair+1], coll_q[2*pair]}),
          .ram_rdata(y_rdata[2*pair*MCH_CHEST_WORD_W+:2*MCH_CHEST_WORD_W])
      );
    end
  endgenerate

  // burst setup
  mch_chest_setup u_setup (
      .clk(clk),
      .rst_n(rst_n),
      .setup_start(setup_start_q),
      .setup_nlog2(act_nlog2_q),
      .setup_short_ok(act_short_ok_q),
      .setup_cp(act_cp_q),
      .setup_df(act_df_q),
      .setup_boost(act_boost_q),
      .setup_c1(act_c1_q),
      .setup_c2(act_c2_q),
      .setup_c3(act_c3_q),
      .setup_tset(act_tset_q),
      .setup_pat_set(chest_pat_set),
      .setup_pat_addr(chest_pat_addr),
      .setup_pat_data(chest_pat_data),
      .setup_g_start(g_start_q),
      .setup_g(act_g_q),
      .setup_t_start(taps_start_q),
      .setup_angle(cordic_angle),
      .setup_done(setup_done),
      .setup_k_done(setup_k_done),
      .setup_t_done(setup_t_done),
      .setup_vq(setup_vq),
      .setup_c0(tap_c0),
      .setup_a1(tap_a1),
      .setup_a2(tap_a2),
      .setup_a3(tap_a3),
      .setup_b1(tap_b1),
      .setup_b2(tap_b2),
      .setup_b3(tap_b3),
      .setup_kr(rot_kr),
      .setup_ki(rot_ki),
      .setup_rho(setup_rho),
      .setup_lat_mod(lat_mod),
      .setup_lat_div(lat_div),
      .setup_pattern(pattern)
  );

  // burst sequencing: rotation, pass, fine timing
  wire [MCH_PAT_W-1:0] off0 = pattern[0+:MCH_PAT_W];
  wire [MCH_PAT_W-1:0] off1 = (act_period_q == 5'd1) ? pattern[0+:MCH_PAT_W] : pattern[MCH_PAT_W+:MCH_PAT_W];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bstate_q <= BS_IDLE;
      g_start_q <= 1'b0;
      pass_start_q <= 1'b0;
      pass_smooth_q <= 1'b0;
      cordic_start_q <= 1'b0;
      taps_start_q <= 1'b0;
      noise_start_q <= 1'b0;
      outp_init_q <= 1'b0;
      chest_grid_release <= 1'b0;
      chest_go_valid <= 1'b0;
      chest_go_ctx <= {MCH_CTX_W{1'b0}};
      chest_fine_valid <= 1'b0;
      chest_fine_ctx <= {MCH_CTX_W{1'b0}};
      chest_fine_delta <= {MCH_SHIFT_W{1'b0}};
      chest_res_valid <= 1'b0;
      chest_res_ctx <= {MCH_CTX_W{1'b0}};
      chest_res_fine <= {MCH_FINE_W{1'b0}};
      chest_res_nv <= {(MCH_CHAINS * MCH_NV_W) {1'b0}};
      chest_res_flags <= {MCH_FLAGS_W{1'b0}};
      slot_nlog2_q <= {(MCH_CHEST_BLOCKS * MCH_NLOG2_W) {1'b0}};
      slot_df_q <= {(MCH_CHEST_BLOCKS * MCH_CHEST_DF_W) {1'b0}};
      slot_period_q <= {(MCH_CHEST_BLOCKS * MCH_DESC_PPERIOD_W) {1'b0}};
      slot_pattern_q <= {(MCH_CHEST_BLOCKS * MCH_CHEST_PAT_NUM * MCH_PAT_W) {1'b0}};
      slot_rho_q <= {(MCH_CHEST_BLOCKS * MCH_CHEST_RHO_W) {1'b0}};
      slot_shift_q <= {(MCH_CHEST_BLOCKS * MCH_CHEST_SHIFT_W) {1'b0}};
      slot_nv_q <= {(MCH_CHEST_BLOCKS * MCH_CHAINS * MCH_NV_W) {1'b0}};
      slot_tset_q <= {MCH_CTX_NUM{1'b0}};
      slot_mask_q <= {(MCH_CHEST_BLOCKS * MCH_CHAINS) {1'b0}};
      slot_mod_q <= {(MCH_CHEST_BLOCKS * MCH_CHEST_MOD_W) {1'b0}};
      slot_scale_q <= {(MCH_CHEST_BLOCKS * MCH_CHEST_SCALE_W) {1'b0}};
    end else begin
      g_start_q <= 1'b0;
      pass_start_q <= 1'b0;
      cordic_start_q <= 1'b0;
      taps_start_q <= 1'b0;
      noise_start_q <= 1'b0;
      outp_init_q <= 1'b0;
      chest_grid_release <= 1'b0;
      chest_go_valid <= 1'b0;
      chest_fine_valid <= 1'b0;
      chest_res_valid <= 1'b0;
      case (bstate_q)
        BS_IDLE: begin
          if (y_busy_q & act_stored_q & act_have_g_q & setup_done) begin
            g_start_q <= 1'b1;
            bstate_q  <= BS_KICK;
          end
        end
        BS_KICK: begin
          if (setup_k_done & ~g_start_q) begin
            pass_start_q <= 1'b1;
            pass_smooth_q <= 1'b0;
            bstate_q <= BS_SLOPE;
            slot_nlog2_q[act_base_q*MCH_NLOG2_W+:MCH_NLOG2_W] <= act_nlog2_q;
            slot_df_q[act_base_q*MCH_CHEST_DF_W+:MCH_CHEST_DF_W] <= act_df_q;
            slot_period_q[act_base_q*MCH_DESC_PPERIOD_W+:MCH_DESC_PPERIOD_W] <= act_period_q;
            slot_pattern_q[act_base_q*MCH_CHEST_PAT_NUM*MCH_PAT_W+:MCH_CHEST_PAT_NUM*MCH_PAT_W] <= pattern;
            slot_rho_q[act_base_q*MCH_CHEST_RHO_W+:MCH_CHEST_RHO_W] <= setup_rho;
            slot_shift_q[act_base_q*MCH_CHEST_SHIFT_W+:MCH_CHEST_SHIFT_W] <= act_shift_q;
            slot_tset_q[act_ctx_q] <= act_tset_q;
            slot_mask_q[act_base_q*MCH_CHAINS+:MCH_CHAINS] <= act_mask_q;
            slot_mod_q[act_base_q*MCH_CHEST_MOD_W+:MCH_CHEST_MOD_W] <= act_mod_q;
            slot_scale_q[act_base_q*MCH_CHEST_SCALE_W+:MCH_CHEST_SCALE_W] <= act_scale_q;
          end
        end
        BS_SLOPE: begin
          if (pass_done) begin
            cordic_start_q <= 1'b1;
            bstate_q <= BS_ANGLE;
          end
        end
        BS_ANGLE: begin
          if (cordic_done) begin
            taps_start_q <= 1'b1;
            bstate_q <= BS_TAPS;
          end
        end
        BS_TAPS: begin
          if (setup_t_done) begin
            pass_start_q <= 1'b1;
            pass_smooth_q <= 1'b1;
            bstate_q <= BS_SMOOTH;
          end
        end
        BS_SMOOTH: begin
          if (pass_done) begin
            noise_start_q <= 1'b1;
            chest_grid_release <= 1'b1;
            bstate_q <= BS_NOISE;
          end
        end
        default: begin
          if (noise_done) begin
            bstate_q <= BS_IDLE;
            outp_init_q <= 1'b1;
            slot_nv_q[act_base_q*MCH_CHAINS*MCH_NV_W+:MCH_CHAINS*MCH_NV_W] <= noise_nv;
            chest_go_valid <= 1'b1;
            chest_go_ctx <= act_ctx_q;
            chest_res_valid <= 1'b1;
            chest_res_ctx <= act_ctx_q;
            chest_res_fine <= cordic_fine;
            chest_res_nv <= noise_nv;
            chest_res_flags <= {MCH_FLAGS_W{1'b0}};
            chest_res_flags[MCH_FLAG_AGC_SHORT_DROP] <= ~act_short_ok_q;
            chest_res_flags[MCH_FLAG_AGC_FULL_INVALID] <= act_full_agc_q;
            chest_res_flags[MCH_FLAG_FINE_SHIFT] <= cordic_shift;
            // The window sequencer takes one fine record per pass, a null one when nothing shifts.
            chest_fine_valid <= 1'b1;
            chest_fine_ctx <= act_ctx_q;
            chest_fine_delta <= cordic_shift ? cordic_delta : {MCH_SHIFT_W{1'b0}};
          end
        end
      endcase
    end
  end

  // channel pass
  wire outp_snap_next;
  wire pass_h_wr_en;
  wire [MCH_CHEST_STORE_AW-1:0] pass_h_wr_addr;
  wire [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] pass_h_wr_data;
  wire pass_snap_valid;
  wire pass_snap_odd;
  wire [MCH_LATTICE_W-1:0] pass_snap_idx;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] pass_snap_data;
  wire pass_snap_idle;

  mch_chest_pass u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .pass_start(pass_start_q),
      .pass_smooth(pass_smooth_q),
      .pass_nlog2(act_nlog2_q),
      .pass_used(act_used_q),
      .pass_mask(act_mask_q),
      .pass_g(act_g_q),
      .pass_short_ok(act_short_ok_q),
      .pass_df(act_df_q),
      .pass_off0(off0),
      .pass_off1(off1),
      .pass_lat_mod(lat_mod),
      .pass_lat_div(lat_div),
      .pass_c0(tap_c0),
      .pass_c1(act_c1_q),
      .pass_c2(act_c2_q),
      .pass_c3(act_c3_q),
      .pass_a1(tap_a1),
      .pass_a2(tap_a2),
      .pass_a3(tap_a3),
      .pass_b1(tap_b1),
      .pass_b2(tap_b2),
      .pass_b3(tap_b3),
      .pass_kr(rot_kr),
      .pass_ki(rot_ki),
      .pass_y_rd_en(pass_y_rd_en),
      .pass_y_rd_addr(pass_y_rd_addr),
      .pass_y_rd_data(y_rdata),
      .pass_grid_rd_en(chest_grid_rd_en),
      .pass_grid_rd_addr(chest_grid_rd_addr),
      .pass_grid_rd_data(chest_grid_rd_data),
      .pass_x1_addr(chest_x1_addr),
      .pass_x1_data(chest_x1_data),
      .pass_x2_addr(chest_x2_addr),
      .pass_x2_data(chest_x2_data),
      .pass_h_wr_en(pass_h_wr_en),
      .pass_h_wr_addr(pass_h_wr_addr),
      .pass_h_wr_data(pass_h_wr_data),
      .pass_snap_block(outp_snap_next),
      .pass_snap_valid(pass_snap_valid),
      .pass_snap_odd(pass_snap_odd),
      .pass_snap_idx(pass_snap_idx),
      .pass_snap_data(pass_snap_data),
      .pass_snap_idle(pass_snap_idle),
      .pass_busy(pass_busy),
      .pass_done(pass_done),
      .pass_nv_acc(nv_acc),
      .pass_slope_re(slope_re),
      .pass_slope_im(slope_im),
      .pass_inner_count(inner_count)
  );

  assign chest_x1_set = act_tset_q;
  assign chest_x2_set = act_tset_q;

  mch_chest_cordic u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .cordic_start(cordic_start_q),
      .cordic_re(slope_re),
      .cordic_im(slope_im),
      .cordic_nlog2(act_nlog2_q),
      .cordic_cp(act_cp_q),
      .cordic_thresh(act_thresh_q),
      .cordic_done(cordic_done),
      .cordic_angle(cordic_angle),
      .cordic_fine(cordic_fine),
      .cordic_shift(cordic_shift),
      .cordic_delta(cordic_delta)
  );

  mch_chest_noise u_noise (
      .clk(clk),
      .rst_n(rst_n),
      .noise_start(noise_start_q),
      .noise_vq(setup_vq),
      .noise_count(inner_count),
      .noise_mask(act_mask_q),
      .noise_acc(nv_acc),
      .noise_done(noise_done),
      .noise_nv(noise_nv)
  );

  // Channel store: 24 blocks of 128 words (512 bins) per chain. A burst's word w
  // lies in block (base + w / 128) mod 24 at address w mod 128. The pass and an
  // output pass always serve different bursts, so they never meet in a block.
  wire outp_h_en;
  wire outp_h_we;
  wire [MCH_CHEST_BLK_W-1:0] outp_h_slot;
  wire [MCH_CHEST_STORE_AW-1:0] outp_h_addr;
  wire [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] outp_h_wdata;
  wire [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] h_rdata;

  localparam integer WORD_HI_W = MCH_CHEST_STORE_AW - MCH_CHEST_BLK_AW;

  /* verilator lint_off UNUSEDSIGNAL */
  function [MCH_CHEST_BLK_W-1:0] block_of;
    input [MCH_CHEST_BLK_W-1:0] base;
    input [WORD_HI_W-1:0] word_high;
    reg [MCH_CHEST_BLK_W:0] sum;
    reg [MCH_CHEST_BLK_W:0] wrapped;
    begin
      sum = {1'b0, base} + {{(MCH_CHEST_BLK_W + 1 - WORD_HI_W) {1'b0}}, word_high};
      wrapped = (sum >= MCH_CHEST_BLOCKS_ALL) ? (sum - MCH_CHEST_BLOCKS_ALL) : sum;
      block_of = wrapped[MCH_CHEST_BLK_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [MCH_CHEST_BLK_W-1:0] pass_blk = block_of(
      act_base_q, pass_h_wr_addr[MCH_CHEST_STORE_AW-1:MCH_CHEST_BLK_AW]
  );
  wire [MCH_CHEST_BLK_W-1:0] outp_blk = block_of(
      outp_h_slot, outp_h_addr[MCH_CHEST_STORE_AW-1:MCH_CHEST_BLK_AW]
  );

  mch_chest_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .store_pass_en(pass_busy & pass_h_wr_en),
      .store_pass_blk(pass_blk),
      .store_pass_addr(pass_h_wr_addr[MCH_CHEST_BLK_AW-1:0]),
      .store_pass_wdata(pass_h_wr_data),
      .store_outp_en(outp_h_en),
      .store_outp_we(outp_h_we),
      .store_outp_blk(outp_blk),
      .store_outp_addr(outp_h_addr[MCH_CHEST_BLK_AW-1:0]),
      .store_outp_wdata(outp_h_wdata),
      .store_rdata(h_rdata)
  );

  // output pass, told the first block of each bin's burst
  // Every ctx code has an entry, so the port's ctx field selects without a range check.
  wire [MCH_CTX_CODES*MCH_CHEST_BLK_W-1:0] base_codes = {
    {((MCH_CTX_CODES - MCH_CTX_NUM) * MCH_CHEST_BLK_W) {1'b0}}, base_of_ctx_q
  };
  wire [MCH_CHEST_BLK_W-1:0] cy_base = base_codes[chest_cy_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W]*MCH_CHEST_BLK_W+:MCH_CHEST_BLK_W];
  wire outp_snap_valid;
  wire outp_sdone_valid;
  wire [MCH_CTX_W-1:0] outp_sdone_ctx;
  wire [MCH_SYM_W-1:0] outp_sdone_sym;
  wire outp_snap_bank;
  wire [MCH_CHEST_BLK_W-1:0] outp_snap_slot;
  wire outp_snap_odd;
  wire [MCH_LATTICE_W-1:0] outp_snap_idx;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] outp_snap_data;

  mch_chest_outp u_outp (
      .clk(clk),
      .rst_n(rst_n),
      .outp_cy_valid(chest_cy_valid),
      .outp_cy_ready(chest_cy_ready),
      .outp_cy_data(chest_cy_data),
      .outp_cy_bin(chest_cy_bin),
      .outp_cy_class(chest_cy_class),
      .outp_cy_first(chest_cy_first),
      .outp_cy_last(chest_cy_last),
      .outp_cy_tag(chest_cy_tag),
      .outp_cy_base(cy_base),
      .outp_term_req(term_req),
      .outp_term_tag(term_tag_q),
      .outp_term_ack(outp_term_ack),
      .outp_parity_of_ctx(parity_of_ctx_q),
      .outp_init_valid(outp_init_q),
      .outp_init_slot(act_base_q),
      .outp_slot_nlog2(slot_nlog2_q),
      .outp_slot_df(slot_df_q),
      .outp_slot_period(slot_period_q),
      .outp_slot_pattern(slot_pattern_q),
      .outp_slot_rho(slot_rho_q),
      .outp_slot_shift(slot_shift_q),
      .outp_slot_nv(slot_nv_q),
      .outp_slot_tset(slot_tset_q),
      .outp_slot_mask(slot_mask_q),
      .outp_slot_mod(slot_mod_q),
      .outp_slot_scale(slot_scale_q),
      .outp_h_en(outp_h_en),
      .outp_h_we(outp_h_we),
      .outp_h_slot(outp_h_slot),
      .outp_h_addr(outp_h_addr),
      .outp_h_wdata(outp_h_wdata),
      .outp_h_rdata(h_rdata),
      .outp_pn_set(chest_pn_set),
      .outp_pn_addr(chest_pn_addr),
      .outp_pn_data(chest_pn_data),
      .outp_snap_next(outp_snap_next),
      .outp_snap_valid(outp_snap_valid),
      .outp_snap_bank(outp_snap_bank),
      .outp_snap_slot(outp_snap_slot),
      .outp_snap_odd(outp_snap_odd),
      .outp_snap_idx(outp_snap_idx),
      .outp_snap_data(outp_snap_data),
      .outp_sdone_valid(outp_sdone_valid),
      .outp_sdone_ctx(outp_sdone_ctx),
      .outp_sdone_sym(outp_sdone_sym),
      .outp_end_valid(outp_end_valid),
      .outp_end_slot(outp_end_slot),
      .outp_out_valid(chest_out_valid),
      .outp_out_ready(chest_out_ready),
      .outp_out_y(chest_out_y),
      .outp_out_h(chest_out_h),
      .outp_out_nv(chest_out_nv),
      .outp_out_class(chest_out_class),
      .outp_out_bin(chest_out_bin),
      .outp_out_first(chest_out_first),
      .outp_out_last(chest_out_last),
      .outp_out_tag(chest_out_tag),
      .outp_out_mask(chest_out_mask),
      .outp_out_mod(chest_out_mod),
      .outp_out_scale(chest_out_scale)
  );

  // Snapshots-done notices. The output pass's notice has a fixed delay and goes
  // first; the pass's notice for symbols 0 and 1 waits until its snapshot queue
  // is empty and the port is free.
  localparam [MCH_SYM_W-1:0] SYM_FIRST_PAIR = 12'd1;
  reg sdone_pend_q;
  reg [MCH_CTX_W-1:0] sdone_ctx_q;
  reg [MCH_CHEST_BLK_W-1:0] sdone_base_q;
  wire sdone_pass_go = sdone_pend_q & pass_snap_idle & ~outp_sdone_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sdone_pend_q <= 1'b0;
      sdone_ctx_q <= {MCH_CTX_W{1'b0}};
      sdone_base_q <= {MCH_CHEST_BLK_W{1'b0}};
      chest_sdone_valid <= 1'b0;
      chest_sdone_ctx <= {MCH_CTX_W{1'b0}};
      chest_sdone_sym <= {MCH_SYM_W{1'b0}};
      chest_sdone_base <= {MCH_CHEST_BLOCK_W{1'b0}};
    end else begin
      if ((bstate_q == BS_SMOOTH) & pass_done) begin
        sdone_pend_q <= 1'b1;
        sdone_ctx_q  <= act_ctx_q;
        sdone_base_q <= act_base_q;
      end else if (sdone_pass_go) begin
        sdone_pend_q <= 1'b0;
      end
      chest_sdone_valid <= outp_sdone_valid | sdone_pass_go;
      if (outp_sdone_valid) begin
        chest_sdone_ctx  <= outp_sdone_ctx;
        chest_sdone_sym  <= outp_sdone_sym;
        chest_sdone_base <= {base_codes[outp_sdone_ctx*MCH_CHEST_BLK_W+:MCH_CHEST_BLK_W], 1'b0};
      end else if (sdone_pass_go) begin
        chest_sdone_ctx  <= sdone_ctx_q;
        chest_sdone_sym  <= SYM_FIRST_PAIR;
        chest_sdone_base <= {sdone_base_q, 1'b0};
      end
    end
  end

  // snapshot port: the channel pass waits while the output pass sends one
  assign chest_snap_valid = outp_snap_valid | pass_snap_valid;
  assign chest_snap_bank  = outp_snap_valid ? outp_snap_bank : act_parity_q;
  assign chest_snap_base  = outp_snap_valid ? {outp_snap_slot, 1'b0} : {act_base_q, 1'b0};
  assign chest_snap_odd   = outp_snap_valid ? outp_snap_odd : pass_snap_odd;
  assign chest_snap_idx   = outp_snap_valid ? outp_snap_idx : pass_snap_idx;
  assign chest_snap_data  = outp_snap_valid ? outp_snap_data : pass_snap_data;

endmodule
