// Bound checker of the channel estimator: input skid, output handshake, block allocation and port sharing
module mch_chest_chk (
    clk,
    rst_n,
    chest_in_take,
    chest_in_ready,
    port_beat,
    head_beat,
    head_use,
    skid_head_valid,
    skid_spare_valid,
    chest_out_valid,
    chest_out_ready,
    chest_out_y,
    chest_out_h,
    chest_out_bin,
    chest_out_last,
    chest_out_tag,
    chest_go_valid,
    chest_res_valid,
    chest_snap_valid,
    chest_cy_valid,
    chest_cy_ready,
    chest_cy_last,
    chest_cy_tag,
    chest_sdone_valid,
    chest_fine_valid,
    free_blocks,
    in_blocks,
    y_write,
    y_read,
    y_read_slot,
    y_addr,
    y_addr_slot,
    pass_busy,
    pass_write,
    pass_blk,
    outp_h_en,
    outp_blk,
    pass_snap_valid,
    outp_snap_valid,
    snap_hit,
    snap_arrive,
    snap_queue,
    snap_pick,
    snap_block,
    out_count,
    copy_ready,
    copy_ctx,
    end_valid,
    end_slot,
    pass_open,
    pass_base
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  localparam integer BeatW = MCH_TAG_W + 2 + MCH_BIN_W + MCH_CHAINS * MCH_CPLX_W;
  localparam integer FirstBit = BeatW - MCH_TAG_W - 1;

  input wire clk;
  input wire rst_n;
  input wire chest_in_take;
  input wire chest_in_ready;
  input wire [BeatW-1:0] port_beat;
  input wire [BeatW-1:0] head_beat;
  input wire head_use;
  input wire skid_head_valid;
  input wire skid_spare_valid;
  input wire chest_out_valid;
  input wire chest_out_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_out_y;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_out_h;
  input wire [MCH_BIN_W-1:0] chest_out_bin;
  input wire chest_out_last;
  input wire [MCH_TAG_W-1:0] chest_out_tag;
  input wire chest_go_valid;
  input wire chest_res_valid;
  input wire chest_snap_valid;
  input wire chest_cy_valid;
  input wire chest_cy_ready;
  input wire chest_cy_last;
  input wire [MCH_TAG_W-1:0] chest_cy_tag;
  input wire chest_sdone_valid;
  input wire chest_fine_valid;
  input wire [MCH_CHEST_BLK_W:0] free_blocks;
  input wire [MCH_CHEST_BLK_W:0] in_blocks;
  input wire y_write;
  input wire y_read;
  input wire y_read_slot;
  input wire [MCH_CHEST_STORE_AW-1:0] y_addr;
  input wire [MCH_CHEST_STORE_AW-1:0] y_addr_slot;
  input wire pass_busy;
  input wire pass_write;
  input wire [MCH_CHEST_BLK_W-1:0] pass_blk;
  input wire outp_h_en;
  input wire [MCH_CHEST_BLK_W-1:0] outp_blk;
  input wire pass_snap_valid;
  input wire outp_snap_valid;
  input wire snap_hit;
  input wire [3:0] snap_arrive;
  input wire [3:0] snap_queue;
  input wire [1:0] snap_pick;
  input wire snap_block;
  input wire [MCH_CHEST_BLK_W:0] out_count;
  input wire copy_ready;
  input wire [MCH_CTX_W-1:0] copy_ctx;
  input wire end_valid;
  input wire [MCH_CHEST_BLK_W-1:0] end_slot;
  input wire pass_open;
  input wire [MCH_CHEST_BLK_W-1:0] pass_base;

  wire [MCH_TAG_W-1:0] head_tag = head_beat[BeatW-1-:MCH_TAG_W];
  wire head_first = head_beat[FirstBit];
  wire in_full_first = head_use && head_first && !head_tag[MCH_TAG_BAD_BIT] &&
      (head_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_FULL);

  // Input skid against a queue of the beats taken at the port and not yet used, oldest first.
  // The used beat must be the oldest one, and the skid must hold as many as the queue.
  reg [BeatW-1:0] ghost_q[0:1];
  reg [1:0] ghost_count_q;
  wire [BeatW-1:0] ghost_head = (ghost_count_q != 2'd0) ? ghost_q[0] : port_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ghost_count_q <= 2'd0;
    else ghost_count_q <= ghost_count_q + {1'b0, chest_in_take} - {1'b0, head_use};
  end

  always @(posedge clk) begin : ghost_shift
    reg [BeatW-1:0] entry0;
    reg [BeatW-1:0] entry1;
    entry0 = ghost_q[0];
    entry1 = ghost_q[1];
    if (chest_in_take) begin
      if (ghost_count_q == 2'd0) entry0 = port_beat;
      else entry1 = port_beat;
    end
    if (head_use) entry0 = entry1;
    ghost_q[0] <= entry0;
    ghost_q[1] <= entry1;
  end

  a_skid_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) chest_in_take |-> ghost_count_q < 2'd2);


  a_skid_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ghost_count_q == {1'b0, skid_head_valid} + {1'b0, skid_spare_valid}) &&
      (!skid_spare_valid || skid_head_valid));

  a_skid_no_invent :
  assert property (@(posedge clk) disable iff (!rst_n) head_use |-> (ghost_count_q != 2'd0 || chest_in_take));

  a_skid_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_use |-> head_beat == ghost_head);

  // only a window's first beat is ever kept at the head
  a_skid_first_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((ghost_count_q != 2'd0 || chest_in_take) && !head_use) |-> head_first);

  c_skid_full :
  cover property (@(posedge clk) disable iff (!rst_n) ghost_count_q == 2'd2 && head_use);

  // output beats hold until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chest_out_valid && !chest_out_ready) |=> (chest_out_valid && $stable(
      chest_out_y
  ) && $stable(
      chest_out_h
  ) && $stable(
      chest_out_bin
  ) && $stable(
      chest_out_last
  ) && $stable(
      chest_out_tag
  )));

  // a full-band preamble enters only when its blocks are free
  a_blocks_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_full_first |-> (free_blocks >= in_blocks));

  // never more blocks free than there are
  a_blocks_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_blocks <= MCH_CHEST_BLOCKS);

  // the channel pass and an output pass never meet in a block
  a_block_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pass_busy && pass_write && outp_h_en && (outp_blk == pass_blk)));

  // the preamble store is written and read at different times
  a_store_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(y_write && y_read));

  // the registered read request matches the sweep's present slot: bin (slot + 4g) mod N/4
  a_store_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    (y_read == y_read_slot) && (!y_read || (y_addr == y_addr_slot)));

  // the snapshot port has one source a cycle
  a_snap_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(pass_snap_valid && outp_snap_valid));

  // Write credits of the snapshot port (8 per write, less 5 a cycle) and of the output pass
  // alone (8 per write, less 1 a cycle), never below 0, and the cycles since each slot of the
  // pass's snapshot queue was loaded
  localparam int SnapRateMost = 23;
  localparam int OutpRateMost = 14;
  int rate_q;
  int outp_rate_q;
  int slot_age_q[4];
  wire [3:0] snap_send = (snap_queue != 4'd0 && !snap_block) ? (4'd1 << snap_pick) : 4'd0;
  wire [31:0] rate_next = (rate_q + (chest_snap_valid ? 8 : 0) > 5) ?
      rate_q + (chest_snap_valid ? 8 : 0) - 5 : 0;
  wire [31:0] outp_rate_next = (outp_rate_q + (outp_snap_valid ? 8 : 0) > 1) ?
      outp_rate_q + (outp_snap_valid ? 8 : 0) - 1 : 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= 0;
      outp_rate_q <= 0;
      for (int i = 0; i < 4; i++) slot_age_q[i] <= 8;
    end else begin
      rate_q <= rate_next;
      outp_rate_q <= outp_rate_next;
      for (int i = 0; i < 4; i++) begin
        if (snap_arrive[i]) slot_age_q[i] <= 1;
        else if (slot_age_q[i] < 8) slot_age_q[i] <= slot_age_q[i] + 1;
      end
    end
  end

  // the port writes at most (5 L + 23) / 8 snapshots in any L cycles and the output pass at most
  // (L + 14) / 8; the port's proof assumes the second and the two slot rules below
  a_snap_rate :
  assert property (@(posedge clk) disable iff (!rst_n) rate_next <= SnapRateMost)
  else $error("snapshot write credit %0d above %0d", rate_next, SnapRateMost);

  a_outp_snap_rate :
  assert property (@(posedge clk) disable iff (!rst_n) outp_rate_next <= OutpRateMost)
  else $error("output pass snapshot write credit %0d above %0d", outp_rate_next, OutpRateMost);

  // a slot of the pass's snapshot queue is loaded at most once in 8 cycles, and never while it
  // still holds a snapshot that is not being sent
  generate
    for (genvar slot = 0; slot < 4; slot++) begin : g_snap_slot
      a_snap_slot_gap :
      assert property (@(posedge clk) disable iff (!rst_n)
        snap_arrive[slot] |-> slot_age_q[slot] >= 8);

      a_snap_slot_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
        snap_arrive[slot] |-> !snap_queue[slot] || snap_send[slot]);
    end
  endgenerate

  // go and the channel result leave together
  a_go_result :
  assert property (@(posedge clk) disable iff (!rst_n) chest_go_valid == chest_res_valid);

  // a window shift is only requested with the burst's result
  a_fine_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) chest_fine_valid |-> chest_res_valid);

  // Snapshot bins are flagged a cycle after their take, when the pattern entry is
  // known. The write must come exactly seven cycles after the take, whether or not
  // chest_cy has a gap behind the bin.
  reg [5:0] snap_hist_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snap_hist_q <= 6'b000000;
    else snap_hist_q <= {snap_hist_q[4:0], snap_hit};
  end

  a_snap_hit_take :
  assert property (@(posedge clk) disable iff (!rst_n) snap_hit |-> $past(
      chest_cy_valid && chest_cy_ready && !chest_cy_tag[MCH_TAG_BAD_BIT]
  ));

  a_snap_timing :
  assert property (@(posedge clk) disable iff (!rst_n) outp_snap_valid == snap_hist_q[5]);

  // every burst that has finished its channel pass and not its output holds a block
  // a good FULL window starts its burst with that burst's own record copy
  a_full_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_full_first |-> copy_ready && copy_ctx == head_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W]);

  // a bad window arrives while another burst's channel pass runs, so its terminator must wait
  c_bad_during_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
    head_use && head_first && head_tag[MCH_TAG_BAD_BIT] && pass_busy);

  // an output pass never ends the burst whose channel pass still writes its blocks
  a_end_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> !(pass_open && end_slot == pass_base));

  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= MCH_CHEST_BLOCKS);

  // a data symbol's snapshots-done notice comes eight cycles after its last bin was taken
  a_sdone_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chest_cy_valid && chest_cy_ready && chest_cy_last && !chest_cy_tag[MCH_TAG_BAD_BIT]) |-> ##8
      chest_sdone_valid);

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // ready follows the skid's fill alone, with its value sampled in the release cycle too
  a_skid_ready :
  assert property (@(posedge clk) reset_applied |-> chest_in_ready == (rst_n && ghost_count_q < 2'd2));

  // nothing is taken and nothing leaves while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> (!chest_in_ready && !chest_cy_ready &&
      !chest_out_valid && !chest_go_valid && !chest_res_valid && !chest_snap_valid && !chest_sdone_valid));

endmodule
