// Bound checker of tracking: reset, output handshake, queues, snapshot bank use, loop outputs
module mch_track_chk (
    clk,
    rst_n,
    track_in_ready,
    track_nat_valid,
    track_nat_ready,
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
    track_cor_slip,
    track_res_valid,
    track_snap_valid,
    snap_write,
    snap_rd_en,
    beat_count,
    rec_count,
    rec_pop,
    rec_empty,
    outstanding,
    walk_start,
    head_tag,
    copy_ready,
    copy_ctx,
    copy_wait
);

  `include "mch_all.vh"
  `include "mch_track.vh"

  input wire clk;
  input wire rst_n;
  input wire track_in_ready;
  input wire track_nat_valid;
  input wire track_nat_ready;
  input wire track_cy_valid;
  input wire track_cy_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_cy_data;
  input wire [MCH_BIN_W-1:0] track_cy_bin;
  input wire [MCH_CLASS_W-1:0] track_cy_class;
  input wire track_cy_first;
  input wire track_cy_last;
  input wire [MCH_TAG_W-1:0] track_cy_tag;
  input wire track_cor_valid;
  input wire [MCH_CTX_W-1:0] track_cor_ctx;
  input wire [MCH_SYM_W-1:0] track_cor_sym;
  input wire [MCH_DELTA_W-1:0] track_cor_slip;
  input wire track_res_valid;
  input wire track_snap_valid;
  input wire snap_write;
  input wire snap_rd_en;
  input wire [MCH_TRK_NAT_AW:0] beat_count;
  input wire [MCH_TRK_EST_AW:0] rec_count;
  input wire rec_pop;
  input wire rec_empty;
  input wire [MCH_TRK_EST_AW+1:0] outstanding;
  input wire walk_start;
  input wire [MCH_TAG_W-1:0] head_tag;
  input wire copy_ready;
  input wire [MCH_CTX_W-1:0] copy_ctx;
  input wire copy_wait;

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !(track_nat_valid && track_nat_ready) &&
      !track_cy_valid && !track_cor_valid && !track_res_valid);

  cy_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_cy_valid && !track_cy_ready |=> track_cy_valid && $stable(track_cy_data) &&
      $stable(track_cy_bin) && $stable(track_cy_class) && $stable(track_cy_first) &&
      $stable(track_cy_last) && $stable(track_cy_tag));

  cy_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_cy_valid |-> !$isunknown({track_cy_data, track_cy_bin, track_cy_class, track_cy_tag}));

  // a bad window's beat is never classified as a bin to use
  bad_is_null :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_cy_valid && track_cy_tag[MCH_TAG_BAD_BIT] |-> track_cy_class == MCH_CLASS_NULL);

  // a snapshot write never lands in the cycle of a walk's snapshot read
  snapshot_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(snap_write && snap_rd_en));

  // queues
  beat_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) beat_count <= MCH_TRK_NAT_DEPTH);

  record_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rec_count <= MCH_TRK_EST_DEPTH);

  record_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) rec_pop |-> !rec_empty);

  outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= MCH_TRK_EST_DEPTH);

  slip_is_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_cor_valid |-> track_cor_slip != 2'b10);

  // correction records of a context leave in symbol order, one per symbol
  logic [MCH_SYM_W-1:0] next_sym[MCH_CTX_NUM];
  logic [MCH_CTX_NUM-1:0] sym_known;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_known <= '0;
    end else if (track_cor_valid) begin
      sym_known[track_cor_ctx] <= 1'b1;
      next_sym[track_cor_ctx] <= track_cor_sym + 1'b1;
    end
  end

  records_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_cor_valid && sym_known[track_cor_ctx] && track_cor_sym != 0 |->
      track_cor_sym == next_sym[track_cor_ctx]);

  // every walk runs on the record copy of its own burst
  walk_on_own_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_start |-> copy_ready && copy_ctx == head_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W]);

  // cycles in which only the record copy held a walk back
  int copy_wait_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && copy_wait) copy_wait_cycles <= copy_wait_cycles + 1;
  end

  final begin
    $display("track: walk waits for the record copy %0d cycles", copy_wait_cycles);
  end

endmodule
