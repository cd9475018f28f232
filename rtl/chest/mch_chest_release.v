// Release side of the output pass: beats wait in the hold queue until the delta of the next
// pilot is known, then six release stages interpolate between the two pilot deltas, update H
// and send the beat. The word of four updated bins is handed back for its write-back.
module mch_chest_release (
    clk,
    rst_n,
    rel_push,
    rel_y,
    rel_hr,
    rel_class,
    rel_bin,
    rel_first,
    rel_last,
    rel_bad,
    rel_term,
    rel_tag,
    rel_slot,
    rel_delta,
    rel_full,
    rel_nlog2_all,
    rel_df_all,
    rel_shift_all,
    rel_nv_all,
    rel_mask_all,
    rel_mod_all,
    rel_scale_all,
    rel_wb_push,
    rel_wb_slot,
    rel_wb_addr,
    rel_wb_data,
    rel_end_valid,
    rel_end_slot,
    rel_out_valid,
    rel_out_ready,
    rel_out_y,
    rel_out_h,
    rel_out_nv,
    rel_out_class,
    rel_out_bin,
    rel_out_first,
    rel_out_last,
    rel_out_tag,
    rel_out_mask,
    rel_out_mod,
    rel_out_scale
);

  `include "mch_all.vh"
  `include "mch_chest.vh"
  `include "mch_track.vh"

  localparam integer BLOCK_CODES = 1 << MCH_CHEST_BLK_W;
  localparam integer D_W = MCH_CHEST_DELTA_W;

  input wire clk;
  input wire rst_n;
  input wire rel_push;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] rel_y;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] rel_hr;
  input wire [MCH_CLASS_W-1:0] rel_class;
  input wire [MCH_BIN_W-1:0] rel_bin;
  input wire rel_first;
  input wire rel_last;
  input wire rel_bad;
  input wire rel_term;
  input wire [MCH_TAG_W-1:0] rel_tag;
  input wire [MCH_CHEST_BLK_W-1:0] rel_slot;
  input wire [2*MCH_CHAINS*D_W-1:0] rel_delta;
  output wire rel_full;
  input wire [BLOCK_CODES*MCH_NLOG2_W-1:0] rel_nlog2_all;
  input wire [BLOCK_CODES*MCH_CHEST_DF_W-1:0] rel_df_all;
  input wire [BLOCK_CODES*MCH_CHEST_SHIFT_W-1:0] rel_shift_all;
  input wire [BLOCK_CODES*MCH_CHAINS*MCH_NV_W-1:0] rel_nv_all;
  input wire [BLOCK_CODES*MCH_CHAINS-1:0] rel_mask_all;
  input wire [BLOCK_CODES*MCH_CHEST_MOD_W-1:0] rel_mod_all;
  input wire [BLOCK_CODES*MCH_CHEST_SCALE_W-1:0] rel_scale_all;
  output wire rel_wb_push;
  output wire [MCH_CHEST_BLK_W-1:0] rel_wb_slot;
  output wire [MCH_CHEST_STORE_AW-1:0] rel_wb_addr;
  output reg [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] rel_wb_data;
  output reg rel_end_valid;
  output reg [MCH_CHEST_BLK_W-1:0] rel_end_slot;
  output wire rel_out_valid;
  input wire rel_out_ready;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] rel_out_y;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] rel_out_h;
  output wire [MCH_CHAINS*MCH_NV_W-1:0] rel_out_nv;
  output wire [MCH_CLASS_W-1:0] rel_out_class;
  output wire [MCH_BIN_W-1:0] rel_out_bin;
  output wire rel_out_first;
  output wire rel_out_last;
  output wire [MCH_TAG_W-1:0] rel_out_tag;
  output wire [MCH_CHAINS-1:0] rel_out_mask;
  output wire [MCH_CHEST_MOD_W-1:0] rel_out_mod;
  output wire [MCH_CHEST_SCALE_W-1:0] rel_out_scale;

  localparam signed [MCH_FFT_W-1:0] H_MAX = 16'sh7FFF;
  localparam signed [MCH_FFT_W-1:0] H_MIN = 16'sh8000;

  integer c;
  integer st;

  wire hq_full;

  // hold queue: a beat waits until the delta of the pilot after it is known
  localparam integer HQ_DEPTH = MCH_CHEST_HOLD_DEPTH;
  localparam integer HQ_AW = MCH_CHEST_HOLD_AW;
  localparam integer ENTRY_W = MCH_CHEST_HOLD_ENTRY_W;
  localparam integer SLICE_W = MCH_CHEST_HOLD_SLICE_W;
  localparam integer SLICES = MCH_CHEST_HOLD_SLICES;
  localparam integer PF_DEPTH = MCH_CHEST_PF_DEPTH;
  localparam integer DQ_DEPTH = MCH_CHEST_DQ_DEPTH;
  localparam integer DQ_AW = MCH_CHEST_DQ_AW;
  localparam integer DQ_W = 1 + 2 * MCH_CHAINS * D_W;
  localparam integer W_W = 17;
  localparam integer PROD_W = D_W + 1 + W_W;
  localparam integer BACK = MCH_CHEST_BACK;

  wire [MCH_NLOG2_W-1:0] push_nlog2 = rel_nlog2_all[rel_slot*MCH_NLOG2_W+:MCH_NLOG2_W];
  wire [MCH_CHEST_DF_W-1:0] push_df = rel_df_all[rel_slot*MCH_CHEST_DF_W+:MCH_CHEST_DF_W];
  wire [MCH_BIN_W-1:0] half_bin = 12'd2048 >> (MCH_CHEST_NLOG2_TOP - push_nlog2);
  wire half_start = rel_first | (rel_bin == half_bin);
  wire half_end = rel_last | (rel_bin == half_bin - 1'b1);
  wire push_pilot = ~rel_bad & (rel_class == MCH_CLASS_PILOT);

  // segment state of the taking side
  reg seg_have_q;
  reg seg_open_q;
  reg [MCH_CHEST_DF_W-1:0] seg_dist_q;
  reg [HQ_AW:0] wr_ptr_q;
  reg [HQ_AW:0] rel_ptr_q;
  reg [HQ_AW:0] rd_ptr_q;
  wire have_now = ~half_start & seg_have_q;
  wire open_now = ~half_start & seg_open_q;
  wire [MCH_CHEST_DF_W-1:0] dist_next = seg_dist_q + 1'b1;
  wire seg_close = open_now & ((dist_next == push_df) | half_end);
  wire entry_has = ~rel_bad & (push_pilot | have_now);

  assign hq_full = (wr_ptr_q - rd_ptr_q) == HQ_DEPTH[HQ_AW:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_have_q <= 1'b0;
      seg_open_q <= 1'b0;
      seg_dist_q <= {MCH_CHEST_DF_W{1'b0}};
      wr_ptr_q   <= {(HQ_AW + 1) {1'b0}};
      rel_ptr_q  <= {(HQ_AW + 1) {1'b0}};
    end else if (rel_push) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
      if (rel_bad) begin
        seg_have_q <= 1'b0;
        seg_open_q <= 1'b0;
        rel_ptr_q  <= wr_ptr_q + 1'b1;
      end else if (push_pilot) begin
        seg_have_q <= 1'b1;
        seg_open_q <= ~half_end;
        seg_dist_q <= {MCH_CHEST_DF_W{1'b0}};
        rel_ptr_q  <= half_end ? wr_ptr_q + 1'b1 : wr_ptr_q;
      end else begin
        seg_have_q <= have_now;
        seg_open_q <= open_now & ~seg_close;
        seg_dist_q <= dist_next;
        if (!open_now || seg_close) begin
          rel_ptr_q <= wr_ptr_q + 1'b1;
        end
      end
    end
  end

  // pilot deltas beside the queue, each with a mark that it continues the previous pilot
  reg  [DQ_W-1:0] dq_mem  [0:DQ_DEPTH-1];
  reg  [ DQ_AW:0] dq_wr_q;
  reg  [ DQ_AW:0] dq_rd_q;
  wire [DQ_W-1:0] dq_in;

  assign dq_in[DQ_W-2:0] = rel_delta;
  assign dq_in[DQ_W-1]   = open_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_wr_q <= {(DQ_AW + 1) {1'b0}};
    end else if (rel_push & push_pilot) begin
      dq_wr_q <= dq_wr_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rel_push & push_pilot) begin
      dq_mem[dq_wr_q[DQ_AW-1:0]] <= dq_in;
    end
  end

  // queue storage, split into arrays of at most 4,096 bits
  wire [SLICES*SLICE_W-1:0] entry_in;
  // the last slice is padded
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLICES*SLICE_W-1:0] entry_out;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rd_issue;

  generate
    if (SLICES * SLICE_W > ENTRY_W) begin : g_pad
      assign entry_in[SLICES*SLICE_W-1:ENTRY_W] = {(SLICES * SLICE_W - ENTRY_W) {1'b0}};
    end
  endgenerate

  assign entry_in[ENTRY_W-1:0] = {
    rel_y,
    rel_hr,
    rel_class,
    rel_bin,
    rel_first,
    rel_last,
    rel_bad,
    rel_term,
    entry_has,
    rel_tag,
    rel_slot
  };

  genvar sl;
  generate
    for (sl = 0; sl < SLICES; sl = sl + 1) begin : g_slice
      mch_ram_tp #(
          .DEPTH(HQ_DEPTH),
          .WIDTH(SLICE_W),
          .AW(HQ_AW)
      ) u_hold (
          .clk(clk),
          .ram_we(rel_push),
          .ram_waddr(wr_ptr_q[HQ_AW-1:0]),
          .ram_wdata(entry_in[sl*SLICE_W+:SLICE_W]),
          .ram_re(rd_issue),
          .ram_raddr(rd_ptr_q[HQ_AW-1:0]),
          .ram_rdata(entry_out[sl*SLICE_W+:SLICE_W])
      );
    end
  endgenerate

  // reads run two cycles ahead into a small prefetch buffer
  reg [1:0] rd_pipe_q;
  reg [2:0] pf_count_q;
  reg [1:0] pf_wr_q;
  reg [1:0] pf_rd_q;
  reg [ENTRY_W-1:0] pf_mem[0:PF_DEPTH-1];
  wire [2:0] pf_busy = pf_count_q + {2'b00, rd_pipe_q[0]} + {2'b00, rd_pipe_q[1]};
  wire pf_pop;

  assign rd_issue = (rd_ptr_q != rel_ptr_q) & (pf_busy < PF_DEPTH[2:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q   <= {(HQ_AW + 1) {1'b0}};
      rd_pipe_q  <= 2'b00;
      pf_count_q <= 3'd0;
      pf_wr_q    <= 2'd0;
      pf_rd_q    <= 2'd0;
    end else begin
      rd_pipe_q <= {rd_pipe_q[0], rd_issue};
      if (rd_issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (rd_pipe_q[1]) begin
        pf_wr_q <= pf_wr_q + 1'b1;
      end
      if (pf_pop) begin
        pf_rd_q <= pf_rd_q + 1'b1;
      end
      pf_count_q <= pf_count_q + {2'b00, rd_pipe_q[1]} - {2'b00, pf_pop};
    end
  end

  always @(posedge clk) begin
    if (rd_pipe_q[1]) begin
      pf_mem[pf_wr_q] <= entry_out[ENTRY_W-1:0];
    end
  end

  // head of the prefetch buffer
  wire [ENTRY_W-1:0] head = pf_mem[pf_rd_q];
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] head_y;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] head_hr;
  wire [MCH_CLASS_W-1:0] head_cls;
  wire [MCH_BIN_W-1:0] head_bin;
  wire head_first;
  wire head_last;
  wire head_bad;
  wire head_term;
  wire head_has;
  wire [MCH_TAG_W-1:0] head_tag;
  wire [MCH_CHEST_BLK_W-1:0] head_slot;

  assign {head_y, head_hr, head_cls, head_bin, head_first, head_last, head_bad, head_term, head_has, head_tag,
          head_slot} = head;

  // release side, stalls as a whole
  reg vb_q[0:BACK-1];
  reg bb_q[0:BACK-1];
  reg [MCH_CHEST_BLK_W-1:0] sb_q[0:BACK-1];
  reg [MCH_CHAINS*MCH_CPLX_W-1:0] yb_q[0:BACK-1];
  reg [MCH_CHAINS*MCH_CPLX_W-1:0] hb_q[0:BACK-1];
  reg [MCH_BIN_W-1:0] nb_q[0:BACK-1];
  reg [MCH_CLASS_W-1:0] cb_q[0:BACK-1];
  reg fb_q[0:BACK-1];
  reg lb_q[0:BACK-1];
  reg [MCH_TAG_W-1:0] tb_q[0:BACK-1];
  reg xb_q[0:BACK-1];
  reg ub_q[0:BACK-1];

  wire advance_b = ~vb_q[BACK-1] | rel_out_ready;
  assign pf_pop = advance_b & (pf_count_q != 3'd0);
  wire head_pilot = ~head_bad & (head_cls == MCH_CLASS_PILOT);
  wire head_live = head_has & (head_cls != MCH_CLASS_NULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (st = 0; st < BACK; st = st + 1) begin
        vb_q[st] <= 1'b0;
        bb_q[st] <= 1'b0;
        sb_q[st] <= {MCH_CHEST_BLK_W{1'b0}};
        nb_q[st] <= {MCH_BIN_W{1'b0}};
        cb_q[st] <= {MCH_CLASS_W{1'b0}};
        fb_q[st] <= 1'b0;
        lb_q[st] <= 1'b0;
        tb_q[st] <= {MCH_TAG_W{1'b0}};
        xb_q[st] <= 1'b0;
        ub_q[st] <= 1'b0;
      end
    end else if (advance_b) begin
      vb_q[0] <= pf_pop;
      bb_q[0] <= head_bad;
      sb_q[0] <= head_slot;
      nb_q[0] <= head_bin;
      cb_q[0] <= head_cls;
      fb_q[0] <= head_first;
      lb_q[0] <= head_last;
      tb_q[0] <= head_tag;
      xb_q[0] <= head_term;
      ub_q[0] <= pf_pop & head_live;
      for (st = 1; st < BACK; st = st + 1) begin
        vb_q[st] <= vb_q[st-1];
        bb_q[st] <= bb_q[st-1];
        sb_q[st] <= sb_q[st-1];
        nb_q[st] <= nb_q[st-1];
        cb_q[st] <= cb_q[st-1];
        fb_q[st] <= fb_q[st-1];
        lb_q[st] <= lb_q[st-1];
        tb_q[st] <= tb_q[st-1];
        xb_q[st] <= xb_q[st-1];
        ub_q[st] <= ub_q[st-1];
      end
    end
  end

  always @(posedge clk) begin
    if (advance_b) begin
      yb_q[0] <= head_y;
      hb_q[0] <= head_hr;
      for (st = 1; st < BACK; st = st + 1) begin
        yb_q[st] <= yb_q[st-1];
        hb_q[st] <= hb_q[st-1];
      end
    end
  end

  // B0: the pilot deltas around the beat and its distance from the pilot below
  reg [DQ_W-1:0] d0_q;
  reg [DQ_W-1:0] d1_q;
  reg [MCH_CHEST_DF_W-1:0] dist_q;
  reg [DQ_W-1:0] d0_b0;
  reg [DQ_W-1:0] d1_b0;
  reg [MCH_CHEST_DF_W-1:0] dist_b0;
  wire [DQ_AW:0] dq_rd_next = dq_rd_q + 1'b1;
  wire [DQ_W-1:0] dq_head = dq_mem[dq_rd_q[DQ_AW-1:0]];
  wire [DQ_W-1:0] dq_after = dq_mem[dq_rd_next[DQ_AW-1:0]];
  wire dq_two = (dq_wr_q - dq_rd_q) > {{(DQ_AW - 1) {1'b0}}, 2'd1};
  wire [DQ_W-1:0] d1_pick = (dq_two & dq_after[DQ_W-1]) ? dq_after : dq_head;
  wire [MCH_CHEST_DF_W-1:0] dist_more = (dist_q == {MCH_CHEST_DF_W{1'b1}}) ? dist_q : dist_q + 1'b1;
  wire take_pilot = pf_pop & head_pilot;
  wire [MCH_CHEST_DF_W-1:0] head_df = rel_df_all[head_slot*MCH_CHEST_DF_W+:MCH_CHEST_DF_W];
  wire [MCH_TRK_LRCP_W-1:0] head_recip;
  reg [MCH_TRK_LRCP_W-1:0] recip_b0;

  mch_track_lrcp u_lrcp (
      .lrcp_spacing(head_df),
      .lrcp_value  (head_recip)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_rd_q <= {(DQ_AW + 1) {1'b0}};
      dist_q  <= {MCH_CHEST_DF_W{1'b0}};
    end else if (pf_pop) begin
      if (head_pilot) begin
        dq_rd_q <= dq_rd_next;
        dist_q  <= {MCH_CHEST_DF_W{1'b0}};
      end else begin
        dist_q <= dist_more;
      end
    end
  end

  always @(posedge clk) begin
    if (take_pilot) begin
      d0_q <= dq_head;
      d1_q <= d1_pick;
    end
    if (advance_b) begin
      d0_b0 <= take_pilot ? dq_head : d0_q;
      d1_b0 <= take_pilot ? d1_pick : d1_q;
      dist_b0 <= take_pilot ? {MCH_CHEST_DF_W{1'b0}} : dist_more;
      recip_b0 <= head_recip;
    end
  end

  // B1: difference and weight w = (i R) >> 4
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_CHEST_DF_W+MCH_TRK_LRCP_W-1:0] weight_full = dist_b0 * recip_b0;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [W_W-1:0] w_b1;
  reg signed [D_W-1:0] base_re_b1[0:MCH_CHAINS-1];
  reg signed [D_W-1:0] base_im_b1[0:MCH_CHAINS-1];
  reg signed [D_W:0] diff_re_b1[0:MCH_CHAINS-1];
  reg signed [D_W:0] diff_im_b1[0:MCH_CHAINS-1];

  always @(posedge clk) begin
    if (advance_b) begin
      w_b1 <= weight_full[4+:W_W];
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        base_re_b1[c] <= d0_b0[2*c*D_W+:D_W];
        base_im_b1[c] <= d0_b0[(2*c+1)*D_W+:D_W];
        diff_re_b1[c] <= $signed(
            {d1_b0[(2*c+1)*D_W-1], d1_b0[2*c*D_W+:D_W]}
        ) - $signed(
            {d0_b0[(2*c+1)*D_W-1], d0_b0[2*c*D_W+:D_W]}
        );
        diff_im_b1[c] <= $signed(
            {d1_b0[(2*c+2)*D_W-1], d1_b0[(2*c+1)*D_W+:D_W]}
        ) - $signed(
            {d0_b0[(2*c+2)*D_W-1], d0_b0[(2*c+1)*D_W+:D_W]}
        );
      end
    end
  end

  // B2: products, registered on both sides
  reg signed [D_W-1:0] base_re_b2[0:MCH_CHAINS-1];
  reg signed [D_W-1:0] base_im_b2[0:MCH_CHAINS-1];
  reg signed [PROD_W-1:0] prod_re_b2[0:MCH_CHAINS-1];
  reg signed [PROD_W-1:0] prod_im_b2[0:MCH_CHAINS-1];

  always @(posedge clk) begin
    if (advance_b) begin
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        base_re_b2[c] <= base_re_b1[c];
        base_im_b2[c] <= base_im_b1[c];
        prod_re_b2[c] <= diff_re_b1[c] * $signed({1'b0, w_b1});
        prod_im_b2[c] <= diff_im_b1[c] * $signed({1'b0, w_b1});
      end
    end
  end

  // B3: interpolated delta, which stays between its two pilot deltas
  localparam signed [PROD_W-1:0] RND_W = {{(PROD_W - 16) {1'b0}}, 1'b1, 15'd0};
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] prod_re_rnd[0:MCH_CHAINS-1];
  wire signed [PROD_W-1:0] prod_im_rnd[0:MCH_CHAINS-1];
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [D_W-1:0] d_re_b3[0:MCH_CHAINS-1];
  reg signed [D_W-1:0] d_im_b3[0:MCH_CHAINS-1];

  genvar ic;
  generate
    for (ic = 0; ic < MCH_CHAINS; ic = ic + 1) begin : g_interp
      assign prod_re_rnd[ic] = prod_re_b2[ic] + RND_W;
      assign prod_im_rnd[ic] = prod_im_b2[ic] + RND_W;
    end
  endgenerate

  always @(posedge clk) begin
    if (advance_b) begin
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        d_re_b3[c] <= base_re_b2[c] + prod_re_rnd[c][16+:D_W];
        d_im_b3[c] <= base_im_b2[c] + prod_im_rnd[c][16+:D_W];
      end
    end
  end

  // B4: the update step rnd(d, s)
  wire [MCH_CHEST_SHIFT_W-1:0] shift_b3 = rel_shift_all[sb_q[3]*MCH_CHEST_SHIFT_W+:MCH_CHEST_SHIFT_W];
  wire signed [D_W:0] half_step = (shift_b3 == 4'd0) ? {(D_W + 1) {1'b0}} :
      ({{D_W{1'b0}}, 1'b1} <<< (shift_b3 - 4'd1));
  reg signed [D_W:0] rnd_re[0:MCH_CHAINS-1];
  reg signed [D_W:0] rnd_im[0:MCH_CHAINS-1];
  reg signed [D_W-1:0] step_re_b4[0:MCH_CHAINS-1];
  reg signed [D_W-1:0] step_im_b4[0:MCH_CHAINS-1];

  always @(*) begin
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin
      rnd_re[c] = $signed({d_re_b3[c][D_W-1], d_re_b3[c]} + half_step) >>> shift_b3;
      rnd_im[c] = $signed({d_im_b3[c][D_W-1], d_im_b3[c]} + half_step) >>> shift_b3;
    end
  end

  always @(posedge clk) begin
    if (advance_b) begin
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        if (ub_q[3] && (shift_b3 != 4'd0)) begin
          step_re_b4[c] <= rnd_re[c][D_W-1:0];
          step_im_b4[c] <= rnd_im[c][D_W-1:0];
        end else begin
          step_re_b4[c] <= {D_W{1'b0}};
          step_im_b4[c] <= {D_W{1'b0}};
        end
      end
    end
  end

  // B5: updated H, output and write-back
  function [MCH_FFT_W-1:0] sat_h;
    input signed [D_W:0] value;
    begin
      if (value > $signed({{(D_W + 1 - MCH_FFT_W) {1'b0}}, H_MAX})) begin
        sat_h = H_MAX;
      end else if (value < $signed({{(D_W + 1 - MCH_FFT_W) {1'b1}}, H_MIN})) begin
        sat_h = H_MIN;
      end else begin
        sat_h = value[MCH_FFT_W-1:0];
      end
    end
  endfunction

  reg [MCH_CPLX_W-1:0] hn_b5[0:MCH_CHAINS-1];
  reg [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] wb_word_q;

  always @(posedge clk) begin
    if (advance_b) begin
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        hn_b5[c] <= {
          sat_h(
              {{2{hb_q[4][c*MCH_CPLX_W+MCH_CPLX_W-1]}}, hb_q[4][c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W]} +
                           {step_im_b4[c][D_W-1], step_im_b4[c]}
          ),
          sat_h(
              {{2{hb_q[4][c*MCH_CPLX_W+MCH_FFT_W-1]}}, hb_q[4][c*MCH_CPLX_W+:MCH_FFT_W]} +
                           {step_re_b4[c][D_W-1], step_re_b4[c]}
          )
        };
      end
    end
  end

  wire leave = vb_q[BACK-1] & rel_out_ready;
  wire [MCH_CHEST_BLK_W-1:0] out_slot = sb_q[BACK-1];
  wire [MCH_BIN_W-1:0] out_bin = nb_q[BACK-1];
  wire out_bad = bb_q[BACK-1];
  reg [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] wb_d;

  always @(*) begin
    wb_d = wb_word_q;
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin
      wb_d[c*MCH_CHEST_WORD_W+out_bin[1:0]*MCH_CPLX_W+:MCH_CPLX_W] = hn_b5[c];
    end
  end

  always @(posedge clk) begin
    if (leave & ~out_bad) begin
      wb_word_q <= wb_d;
    end
    if (leave & ~out_bad & (out_bin[1:0] == 2'b11)) begin
      rel_wb_data <= wb_d;
    end
  end


  assign rel_wb_push = leave & ~out_bad & (out_bin[1:0] == 2'b11);
  assign rel_wb_slot = out_slot;
  assign rel_wb_addr = out_bin[MCH_BIN_W-1:2];
  assign rel_full = hq_full;

  // A terminator holds no channel-store blocks, so it frees nothing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_end_valid <= 1'b0;
      rel_end_slot  <= {MCH_CHEST_BLK_W{1'b0}};
    end else begin
      rel_end_valid <= leave & lb_q[BACK-1] & ~xb_q[BACK-1] & (out_bad | tb_q[BACK-1][MCH_TAG_LAST_BIT]);
      rel_end_slot <= out_slot;
    end
  end

  // output
  genvar oc;
  generate
    for (oc = 0; oc < MCH_CHAINS; oc = oc + 1) begin : g_out
      assign rel_out_h[oc*MCH_CPLX_W+:MCH_CPLX_W] = out_bad ? {MCH_CPLX_W{1'b0}} : hn_b5[oc];
    end
  endgenerate

  assign rel_out_valid = vb_q[BACK-1];
  assign rel_out_y = yb_q[BACK-1];
  assign rel_out_nv = out_bad ? {(MCH_CHAINS * MCH_NV_W) {1'b0}} :
      rel_nv_all[out_slot*MCH_CHAINS*MCH_NV_W+:MCH_CHAINS*MCH_NV_W];
  assign rel_out_class = cb_q[BACK-1];
  assign rel_out_bin = out_bin;
  assign rel_out_first = fb_q[BACK-1];
  assign rel_out_last = lb_q[BACK-1];
  assign rel_out_tag = tb_q[BACK-1];
  assign rel_out_mask = out_bad ? {MCH_CHAINS{1'b0}} : rel_mask_all[out_slot*MCH_CHAINS+:MCH_CHAINS];
  assign rel_out_mod = out_bad ? {MCH_CHEST_MOD_W{1'b0}} :
      rel_mod_all[out_slot*MCH_CHEST_MOD_W+:MCH_CHEST_MOD_W];
  assign rel_out_scale = out_bad ? {MCH_CHEST_SCALE_W{1'b0}} :
      rel_scale_all[out_slot*MCH_CHEST_SCALE_W+:MCH_CHEST_SCALE_W];

endmodule
