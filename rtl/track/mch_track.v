// Tracking: per data symbol, a pilot phase estimate from a walk of the symbol's pilots in the
// reorder buffer and the phase-ramp correction of the same symbol in natural order, with the
// per-context frequency and sampling loops. This level holds the pilot snapshot store, takes
// the preamble window events from the FFT port and joins the walk, estimate and output parts.
module mch_track (
    clk,
    rst_n,
    track_in_take,
    track_in_ready,
    track_in_first,
    track_in_last,
    track_in_tag,
    track_nat_valid,
    track_nat_ready,
    track_nat_data,
    track_nat_bin,
    track_nat_first,
    track_nat_last,
    track_nat_tag,
    track_head_valid,
    track_head_tag,
    track_walk_valid,
    track_walk_bin,
    track_walk_pop,
    track_walk_data,
    track_credit,
    track_sdone_valid,
    track_sdone_ctx,
    track_sdone_sym,
    track_sdone_base,
    track_g_valid,
    track_g_ctx,
    track_g,
    track_pn_set,
    track_pn_addr,
    track_pn_data,
    track_pat_set,
    track_pat_addr,
    track_pat_data,
    track_snap_valid,
    track_snap_base,
    track_snap_odd,
    track_snap_idx,
    track_snap_data,
    track_rec_req,
    track_rec_ctx,
    track_rec_grant,
    track_rec_valid,
    track_rec_data,
    track_cy_valid,
    track_cy_ready,
    track_cy_data,
    track_cy_bin,
    track_cy_class,
    track_cy_first,
    track_cy_last,
    track_cy_tag,
    track_cor_valid,
    track_cor_ctx,
    track_cor_sym,
    track_cor_freq,
    track_cor_slip,
    track_res_valid,
    track_res_ctx,
    track_res_slips,
    track_res_stuffs
);

  `include "mch_all.vh"
  `include "mch_track.vh"

  input wire clk;
  input wire rst_n;
  input wire track_in_take;
  output wire track_in_ready;
  input wire track_in_first;
  input wire track_in_last;
  input wire [MCH_TAG_W-1:0] track_in_tag;
  input wire track_nat_valid;
  output wire track_nat_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_nat_data;
  input wire [MCH_BIN_W-1:0] track_nat_bin;
  input wire track_nat_first;
  input wire track_nat_last;
  input wire [MCH_TAG_W-1:0] track_nat_tag;
  input wire track_head_valid;
  input wire [MCH_TAG_W-1:0] track_head_tag;
  output wire track_walk_valid;
  output wire [MCH_BIN_W-1:0] track_walk_bin;
  output wire track_walk_pop;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_walk_data;
  output reg track_credit;
  input wire track_sdone_valid;
  input wire [MCH_CTX_W-1:0] track_sdone_ctx;
  input wire [MCH_SYM_W-1:0] track_sdone_sym;
  input wire [MCH_TRK_BASE_W-1:0] track_sdone_base;
  input wire track_g_valid;
  input wire [MCH_CTX_W-1:0] track_g_ctx;
  input wire [MCH_G_W-1:0] track_g;
  output wire track_pn_set;
  output wire [MCH_TBL_PN_AW-1:0] track_pn_addr;
  input wire [MCH_TBL_PN_DW-1:0] track_pn_data;
  output wire track_pat_set;
  output wire [MCH_TBL_PAT_AW-1:0] track_pat_addr;
  input wire [MCH_PAT_W-1:0] track_pat_data;
  input wire track_snap_valid;
  input wire [MCH_TRK_BASE_W-1:0] track_snap_base;
  input wire track_snap_odd;
  input wire [MCH_LATTICE_W-1:0] track_snap_idx;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_snap_data;
  output wire track_rec_req;
  output wire [MCH_CTX_W-1:0] track_rec_ctx;
  input wire track_rec_grant;
  input wire track_rec_valid;
  input wire [MCH_CTX_REC_W-1:0] track_rec_data;
  output wire track_cy_valid;
  input wire track_cy_ready;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_cy_data;
  output wire [MCH_BIN_W-1:0] track_cy_bin;
  output wire [MCH_CLASS_W-1:0] track_cy_class;
  output wire track_cy_first;
  output wire track_cy_last;
  output wire [MCH_TAG_W-1:0] track_cy_tag;
  output wire track_cor_valid;
  output wire [MCH_CTX_W-1:0] track_cor_ctx;
  output wire [MCH_SYM_W-1:0] track_cor_sym;
  output wire [MCH_PHASE_W-1:0] track_cor_freq;
  output wire [MCH_DELTA_W-1:0] track_cor_slip;
  output wire track_res_valid;
  output wire [MCH_CTX_W-1:0] track_res_ctx;
  output wire [MCH_RPT_COUNT_W-1:0] track_res_slips;
  output wire [MCH_RPT_COUNT_W-1:0] track_res_stuffs;


  localparam integer REC_W = MCH_TRK_ANG_W + MCH_TRK_RAMP_W + MCH_USED_W + MCH_DESC_PSPACE_W + MCH_PAT_W;

  wire rec_valid;
  wire [REC_W-1:0] rec_data;
  wire rec_pop;
  wire snap_rd_en;
  wire [MCH_TRK_SNAP_AW-1:0] snap_rd_addr;
  wire [MCH_TRK_SNAP_W-1:0] snap_rd_data;

  // preamble window events at the FFT port; tracking never holds the FFT
  wire [MCH_KIND_W-1:0] in_kind;
  wire event_short;
  wire event_full;
  wire event_bad;

  assign track_in_ready = rst_n;
  assign in_kind = track_in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W];
  assign event_short = track_in_take & track_in_first & (in_kind == MCH_KIND_SHORT);
  assign event_full = track_in_take & track_in_last & (in_kind == MCH_KIND_FULL);
  assign event_bad = track_in_take & track_in_last & track_in_tag[MCH_TAG_BAD_BIT] &
      (in_kind != MCH_KIND_DATA);

  // walk of the pilots out of the reorder buffer
  wire [MCH_TRK_COPY_W-1:0] burst_copy;
  wire est_busy;
  wire est_ready;
  wire est_done;
  wire beat_valid;
  wire [MCH_BIN_W-1:0] beat_bin;
  wire beat_first;
  wire beat_last;
  wire [MCH_TAG_W-1:0] beat_tag;
  wire [MCH_PAT_W-1:0] beat_offset;
  wire [MCH_TRK_BASE_W-1:0] beat_base;
  wire clear_valid;
  wire [MCH_CTX_W-1:0] clear_ctx;

  // a new burst in a slot forgets the slot's snapshot state
  assign clear_valid = track_g_valid | event_short;
  assign clear_ctx   = track_g_valid ? track_g_ctx : track_in_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W];

  mch_track_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .walk_head_valid(track_head_valid),
      .walk_head_tag(track_head_tag),
      .walk_req_valid(track_walk_valid),
      .walk_req_bin(track_walk_bin),
      .walk_pop(track_walk_pop),
      .walk_sdone_valid(track_sdone_valid),
      .walk_sdone_ctx(track_sdone_ctx),
      .walk_sdone_sym(track_sdone_sym),
      .walk_sdone_base(track_sdone_base),
      .walk_snap_busy(track_snap_valid),
      .walk_clear_valid(clear_valid),
      .walk_clear_ctx(clear_ctx),
      .walk_rec_req(track_rec_req),
      .walk_rec_ctx(track_rec_ctx),
      .walk_rec_grant(track_rec_grant),
      .walk_rec_valid(track_rec_valid),
      .walk_rec_data(track_rec_data),
      .walk_copy(burst_copy),
      .walk_pat_set(track_pat_set),
      .walk_pat_addr(track_pat_addr),
      .walk_pat_data(track_pat_data),
      .walk_est_busy(est_busy),
      .walk_est_ready(est_ready),
      .walk_est_done(est_done),
      .walk_beat_valid(beat_valid),
      .walk_beat_bin(beat_bin),
      .walk_beat_first(beat_first),
      .walk_beat_last(beat_last),
      .walk_beat_tag(beat_tag),
      .walk_beat_offset(beat_offset),
      .walk_beat_base(beat_base)
  );

  mch_track_est u_est (
      .clk(clk),
      .rst_n(rst_n),
      .est_in_take(beat_valid),
      .est_in_data(track_walk_data),
      .est_in_bin(beat_bin),
      .est_in_first(beat_first),
      .est_in_last(beat_last),
      .est_in_tag(beat_tag),
      .est_in_offset(beat_offset),
      .est_in_base(beat_base),
      .est_ev_short(event_short),
      .est_ev_full(event_full),
      .est_ev_bad(event_bad),
      .est_ev_ctx(track_in_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W]),
      .est_ev_shift(track_in_tag[MCH_TAG_SHIFT_LSB+:MCH_SHIFT_W]),
      .est_copy(burst_copy),
      .est_g_valid(track_g_valid),
      .est_g_ctx(track_g_ctx),
      .est_g(track_g),
      .est_pn_addr(track_pn_addr),
      .est_pn_data(track_pn_data),
      .est_pn_set(track_pn_set),
      .est_snap_rd_en(snap_rd_en),
      .est_snap_rd_addr(snap_rd_addr),
      .est_snap_rd_data(snap_rd_data),
      .est_busy(est_busy),
      .est_ready(est_ready),
      .est_done(est_done),
      .est_rec_valid(rec_valid),
      .est_rec_data(rec_data),
      .est_rec_pop(rec_pop),
      .est_cor_valid(track_cor_valid),
      .est_cor_ctx(track_cor_ctx),
      .est_cor_sym(track_cor_sym),
      .est_cor_freq(track_cor_freq),
      .est_cor_slip(track_cor_slip),
      .est_res_valid(track_res_valid),
      .est_res_ctx(track_res_ctx),
      .est_res_slips(track_res_slips),
      .est_res_stuffs(track_res_stuffs)
  );

  // one credit per estimate, so the reorder buffer starts the output pass with it ready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_credit <= 1'b0;
    end else begin
      track_credit <= rec_valid;
    end
  end

  // Snapshot store. A write from the channel estimator is delayed so that it lands in the cycle
  // in which a walk read issued one cycle after its arrival would reach the store; the walk
  // issues no read in that cycle, so the single port never takes both.
  localparam [MCH_TRK_SNAP_AW:0] SNAP_ENTRIES = MCH_TRK_SNAP_ENTRIES[MCH_TRK_SNAP_AW:0];
  localparam integer LAG = MCH_TRK_SNAP_WR_LAG;
  wire [MCH_TRK_SNAP_AW:0] write_entry;
  // the wrapped entry is below 3,072, so its top bit is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_TRK_SNAP_AW:0] write_wrap;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LAG-1:0] write_valid_q;
  reg [MCH_TRK_SNAP_AW-1:0] write_addr_q[0:LAG-1];
  reg [MCH_TRK_SNAP_W-1:0] write_data_q[0:LAG-1];
  wire write_now;
  integer w;

  assign write_entry = {1'b0, track_snap_base, 6'd0} +
      {{(MCH_TRK_SNAP_AW - MCH_LATTICE_W) {1'b0}}, track_snap_idx, track_snap_odd};
  assign write_wrap = write_entry - SNAP_ENTRIES;
  assign write_now = write_valid_q[LAG-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= {LAG{1'b0}};
    end else begin
      write_valid_q <= {write_valid_q[LAG-2:0], track_snap_valid};
    end
  end

  always @(posedge clk) begin
    write_addr_q[0] <= (write_entry >= SNAP_ENTRIES) ? write_wrap[MCH_TRK_SNAP_AW-1:0] :
        write_entry[MCH_TRK_SNAP_AW-1:0];
    write_data_q[0] <= track_snap_data;
    for (w = 1; w < LAG; w = w + 1) begin
      write_addr_q[w] <= write_addr_q[w-1];
      write_data_q[w] <= write_data_q[w-1];
    end
  end

  mch_ram_sp #(
      .DEPTH(MCH_TRK_SNAP_ENTRIES),
      .WIDTH(MCH_TRK_SNAP_W),
      .AW(MCH_TRK_SNAP_AW)
  ) u_snapshots (
      .clk(clk),
      .ram_en(write_now | snap_rd_en),
      .ram_we(write_now),
      .ram_addr(write_now ? write_addr_q[LAG-1] : snap_rd_addr),
      .ram_wdata(write_data_q[LAG-1]),
      .ram_rdata(snap_rd_data)
  );

  mch_track_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .out_nat_valid(track_nat_valid),
      .out_nat_ready(track_nat_ready),
      .out_nat_data(track_nat_data),
      .out_nat_bin(track_nat_bin),
      .out_nat_first(track_nat_first),
      .out_nat_last(track_nat_last),
      .out_nat_tag(track_nat_tag),
      .out_rec_valid(rec_valid),
      .out_rec_data(rec_data),
      .out_rec_pop(rec_pop),
      .out_cy_valid(track_cy_valid),
      .out_cy_ready(track_cy_ready),
      .out_cy_data(track_cy_data),
      .out_cy_bin(track_cy_bin),
      .out_cy_class(track_cy_class),
      .out_cy_first(track_cy_first),
      .out_cy_last(track_cy_last),
      .out_cy_tag(track_cy_tag)
  );

endmodule
