// Last-stage properties for the prover, bound into mch_symout: every data bin that is taken
// leaves exactly once and in order, every burst gets exactly one done pulse and in order, and all
// of it happens within DRAIN cycles once the input is quiet and the output ready. Two taken beats
// of free choice carry marks in their payload, and two burst ends carry marks in their context,
// so order is checked on marks alone and no count of bins or bursts is needed.
//
// Without a define the safety properties and the invariants below are asserted from reset. With
// MCH_FORMAL_DRAIN the invariants are assumed in the first cycle instead, from a free state with
// the quiet count at zero, and only the drain check is asserted.
module mch_formal_symout_props #(
    parameter integer CLASS_W = 2,
    parameter integer USER_W = 8,
    parameter integer DRAIN = 12,
    parameter integer DEPTH = 4,
    parameter integer AW = 2,
    parameter integer ENTRY_W = 150
) (
    input wire clk,
    input wire rst_n,
    input wire sym_in_valid,
    input wire sym_in_ready,
    input wire [CLASS_W-1:0] sym_in_class,
    input wire sym_in_last,
    input wire tag_last,
    input wire tag_bad,
    input wire [1:0] in_mark,
    input wire [1:0] end_mark,
    input wire chain0_enabled,
    input wire m_sym_tvalid,
    input wire m_sym_tready,
    input wire [USER_W-1:0] m_sym_tuser,
    input wire [1:0] out_mark,
    input wire sym_done_valid,
    input wire [1:0] done_mark,
    // framer state
    input wire r1_valid,
    input wire [CLASS_W-1:0] r1_class,
    input wire r1_last,
    input wire r1_tag_last,
    input wire r1_bad,
    input wire [1:0] r1_mark,
    input wire [1:0] r1_end_mark,
    input wire r1_side0,
    input wire held_valid,
  input wire burst_fresh,
    input wire [1:0] held_mark,
    input wire held_side0,
    input wire flush_valid,
    input wire flush_term,
    input wire [1:0] flush_mark,
    input wire item_valid,
    input wire [1:0] item_kind,
    input wire [1:0] item_mark,
    input wire item_side0,
    input wire item_done,
    input wire [1:0] item_end_mark,
    // queue state
    input wire [AW:0] flight_count,
    input wire [AW:0] queue_count,
    input wire [AW-1:0] queue_wr,
    input wire [AW-1:0] queue_rd,
    input wire [DEPTH*ENTRY_W-1:0] queue_mem
);

  `include "mch_all.vh"
  `include "mch_eqdm.vh"

  localparam integer QUIET_W = 5;
  localparam [CLASS_W-1:0] ClassData = 1;
  localparam integer UserTerminator = 2;
  localparam integer UserHeader = 3;
  localparam [QUIET_W-1:0] Drain = DRAIN;

  // queue entry fields, as mch_eqdm_outq packs them
  localparam integer E_CTX = MCH_SYM_W;
  localparam integer E_DONE = E_CTX + MCH_CTX_W;
  localparam integer E_DATA = E_DONE + 2 + MCH_EQ_USER_W;
  localparam integer E_KIND = ENTRY_W - MCH_EQ_ITEM_W;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire take = sym_in_valid & sym_in_ready;
  wire data_take = take & (sym_in_class == ClassData) & ~tag_bad;
  wire end_take = take & (tag_bad | (sym_in_last & tag_last));
  wire beat_out = m_sym_tvalid & m_sym_tready;
  wire data_out = beat_out & ~m_sym_tuser[UserHeader] & ~m_sym_tuser[UserTerminator];

  // marked beats and bursts: taken, taken as a data bin, held back, out, done
  reg [1:0] mark_in_q;
  reg [1:0] mark_data_q;
  reg [1:0] mark_held_q;
  reg [1:0] mark_out_q;
  reg [1:0] end_in_q;
  reg [1:0] end_done_q;
  reg [QUIET_W-1:0] quiet_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_in_q <= 2'b00;
      mark_data_q <= 2'b00;
      mark_held_q <= 2'b00;
      mark_out_q <= 2'b00;
      end_in_q <= 2'b00;
      end_done_q <= 2'b00;
      quiet_q <= {QUIET_W{1'b0}};
    end else begin
      if (take) begin
        mark_in_q <= mark_in_q | in_mark;
        mark_data_q <= mark_data_q | (in_mark & {2{data_take}});
      end
      if (end_take) begin
        mark_held_q <= 2'b00;
        end_in_q <= end_in_q | end_mark;
      end else if (data_take) begin
        mark_held_q <= in_mark;
      end
      if (data_out) begin
        mark_out_q <= mark_out_q | out_mark;
      end
      if (sym_done_valid) begin
        end_done_q <= end_done_q | done_mark;
      end
      if (take || !m_sym_tready) begin
        quiet_q <= {QUIET_W{1'b0}};
      end else if (quiet_q != Drain) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  // environment: reset first; each mark on at most one taken beat or burst end, the second after
  // the first; chain 0 enabled
  always @(*) begin
`ifndef MCH_FORMAL_DRAIN
    if (init_q) begin
      assume (!rst_n);
    end
`endif
    if (take) begin
      assume (in_mark != 2'b11);
      assume (!(in_mark[0] && mark_in_q[0]));
      assume (!(in_mark[1] && (mark_in_q[1] || !mark_in_q[0])));
    end
    if (end_take) begin
      assume (end_mark != 2'b11);
      assume (!(end_mark[0] && end_in_q[0]));
      assume (!(end_mark[1] && (end_in_q[1] || !end_in_q[0])));
    end else if (take) begin
      assume (end_mark == 2'b00);
    end
    assume (chain0_enabled);
  end

  // ---------------------------------------------------------------------------------------
  // Where each mark sits. A data mark can be in the input register, the held beat, the item
  // register or a queue entry, and a burst-end mark also in the flush item or the done pulse.
  // Positions count from the queue head, so a smaller position leaves first.
  wire r1_data = (r1_class == ClassData) & ~r1_bad;
  wire r1_end = r1_bad | (r1_last & r1_tag_last);
  wire held_live = held_valid & ~(flush_valid & flush_term);
  wire [AW:0] queue_fill = {1'b0, queue_wr - queue_rd};

  reg [2:0] data_at[0:1];
  reg [3:0] data_pos[0:1];
  reg [2:0] end_at[0:1];
  reg [3:0] end_pos[0:1];
  reg [ENTRY_W-1:0] entry;
  reg entry_live;
  reg [AW-1:0] entry_index;
  integer b;
  integer i;

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      data_at[b] = 3'd0;
      data_pos[b] = 4'd0;
      end_at[b] = 3'd0;
      end_pos[b] = 4'd0;
      if (sym_done_valid && done_mark[b]) begin
        end_at[b] = end_at[b] + 1'b1;
        end_pos[b] = 4'd0;
      end
      for (i = 0; i < DEPTH; i = i + 1) begin
        entry_index = queue_rd + i[AW-1:0];
        entry = queue_mem[entry_index*ENTRY_W+:ENTRY_W];
        entry_live = (i < queue_count);
        if (entry_live && entry[E_KIND+:MCH_EQ_ITEM_W] == MCH_EQ_ITEM_DATA && entry[E_DATA+b]) begin
          data_at[b] = data_at[b] + 1'b1;
          data_pos[b] = i[3:0] + 4'd1;
        end
        if (entry_live && entry[E_DONE] && entry[E_CTX+b]) begin
          end_at[b] = end_at[b] + 1'b1;
          end_pos[b] = i[3:0] + 4'd1;
        end
      end
      if (item_valid && item_kind == MCH_EQ_ITEM_DATA && item_mark[b]) begin
        data_at[b] = data_at[b] + 1'b1;
        data_pos[b] = DEPTH + 1;
      end
      if (item_valid && item_done && item_end_mark[b]) begin
        end_at[b] = end_at[b] + 1'b1;
        end_pos[b] = DEPTH + 1;
      end
      if (held_live && held_mark[b]) begin
        data_at[b] = data_at[b] + 1'b1;
        data_pos[b] = DEPTH + 2;
      end
      if (flush_valid && flush_mark[b]) begin
        end_at[b] = end_at[b] + 1'b1;
        end_pos[b] = DEPTH + 2;
      end
      if (r1_valid && r1_data && r1_mark[b]) begin
        data_at[b] = data_at[b] + 1'b1;
        data_pos[b] = DEPTH + 3;
      end
      if (r1_valid && r1_end && r1_end_mark[b]) begin
        end_at[b] = end_at[b] + 1'b1;
        end_pos[b] = DEPTH + 3;
      end
    end
  end

  // strengthening invariants
  wire [31:0] inv;
  wire r1_newest_end = r1_valid & (r1_data | r1_end);

  // queue and credit
  assign inv[0] = (queue_count <= DEPTH) && (queue_fill[AW-1:0] == queue_count[AW-1:0]);
  assign inv[1] = (flight_count == queue_count) && (queue_count + item_valid <= DEPTH);
  // chain 0 enabled wherever a data beat waits
  assign inv[2] = !r1_valid || r1_side0;
  assign inv[3] = !held_valid || held_side0;
  assign inv[4] = !(item_valid && item_kind == MCH_EQ_ITEM_DATA) || item_side0;
  // mark bookkeeping
  assign inv[5] = ((mark_data_q & ~mark_in_q) == 2'b00) && ((mark_out_q & ~mark_data_q) == 2'b00);
  assign inv[6] = (!mark_in_q[1] || mark_in_q[0]) && ((end_done_q & ~end_in_q) == 2'b00) &&
      (!end_in_q[1] || end_in_q[0]);
  assign inv[7] = (mark_held_q & ~(mark_data_q & ~mark_out_q)) == 2'b00;
  assign inv[8] = !(mark_out_q[1] && mark_data_q[0] && !mark_out_q[0]);
  assign inv[9] = !(end_done_q[1] && !end_done_q[0]);
  // each waiting data mark and burst-end mark sits in exactly one place
  assign inv[10] = data_at[0] == {2'b00, mark_data_q[0] & ~mark_out_q[0]};
  assign inv[11] = data_at[1] == {2'b00, mark_data_q[1] & ~mark_out_q[1]};
  assign inv[12] = end_at[0] == {2'b00, end_in_q[0] & ~end_done_q[0]};
  assign inv[13] = end_at[1] == {2'b00, end_in_q[1] & ~end_done_q[1]};
  // and the first ahead of the second
  assign inv[14] = !(data_at[0] != 0 && data_at[1] != 0) || (data_pos[0] < data_pos[1]);
  assign inv[15] = !(end_at[0] != 0 && end_at[1] != 0) || (end_pos[0] < end_pos[1]);
  // the held-back mark is the newest data bin since the last burst end
  assign inv[16] = !(r1_valid && r1_data && !r1_end) || (mark_held_q == r1_mark);
  assign inv[17] = !(r1_valid && r1_end) || (mark_held_q == 2'b00);
  assign inv[18] = !(r1_valid && r1_data) || ((r1_mark & ~(mark_data_q & ~mark_out_q)) == 2'b00);
  assign inv[19] = (r1_newest_end || flush_valid) ||
      ((mark_held_q & ~held_mark) == 2'b00 && (held_live || mark_held_q == 2'b00));
  assign inv[20] = (r1_newest_end || flush_valid) ||
      (((held_mark & mark_data_q & ~mark_out_q) & ~mark_held_q) == 2'b00) || !held_live;
  assign inv[21] = !flush_valid || held_valid;
  assign inv[22] = !flush_valid || (r1_valid && r1_data) || (mark_held_q == 2'b00);
  assign inv[23] = !(burst_fresh && held_valid);
  assign inv[31:24] = {8{1'b1}};

  always @(posedge clk) begin
    // nothing leaves in reset (an internal ready is free of the reset, so the input side is the
    // upstream unit's rule)
`ifndef MCH_FORMAL_DRAIN
    if (!rst_n) begin
      assert (!m_sym_tvalid && !sym_done_valid);
    end

    if (rst_n && !init_q) begin
      // a marked beat leaves once, only if it was taken as a data bin, the second never ahead of
      // the first when both are data bins
      if (data_out) begin
        assert ((out_mark & ~(mark_data_q & ~mark_out_q)) == 2'b00);
        if (out_mark[1]) begin
          assert (mark_out_q[0] || !mark_data_q[0]);
        end
      end

      // a marked burst is done once, only after its end was taken, the second never ahead of
      // the first
      if (sym_done_valid) begin
        assert ((done_mark & ~(end_in_q & ~end_done_q)) == 2'b00);
        if (done_mark[1]) begin
          assert (end_done_q[0]);
        end
      end

      assert (&inv);
    end
`else
    if (rst_n) begin
      // nothing lost: a quiet input and a ready output drain everything but the held bin
      if (quiet_q == Drain) begin
        assert ((mark_data_q & ~mark_out_q) == mark_held_q);
        assert (end_done_q == end_in_q);
        assert (!m_sym_tvalid);
      end
    end
`endif
  end

`ifdef MCH_FORMAL_DRAIN
  // start anywhere the invariants allow, with the quiet count at zero
  always @(*) begin
    if (init_q) begin
      assume (rst_n);
      assume (&inv);
      assume (quiet_q == {QUIET_W{1'b0}});
    end
  end

  // the assumed start can hold both marks and both bursts in flight with a full queue, and
  // they all leave within the drain
  reg busy_start_q;

  always @(posedge clk) begin
    if (init_q) begin
      busy_start_q <= (mark_data_q & ~mark_out_q) == 2'b11 && (end_in_q & ~end_done_q) == 2'b11 &&
          queue_count == DEPTH;
    end
    if (rst_n && !init_q) begin
      cover (busy_start_q && quiet_q == Drain && mark_out_q == 2'b11 && end_done_q == 2'b11);
    end
  end
`endif

endmodule
