// Bound checker of the last stage (equalizer and demapper, or sync-only formatter): output
// handshake, reset, terminator and framing invariants, credit and queue, done pulses
module mch_eqdm_chk (
    clk,
    rst_n,
    in_valid,
    in_ready,
    out_tdata,
    out_tvalid,
    out_tready,
    out_tlast,
    out_tuser,
    done_valid,
    held_valid,
    flush_valid,
    credit,
    flight_count,
    queue_count,
    queue_push,
    queue_pop
);

  parameter integer DATA_W = 48;
  parameter integer QUEUE_DEPTH = 32;
  parameter integer QUEUE_AW = 5;

  `include "mch_all.vh"
  `include "mch_eqdm.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_ready;
  input wire [DATA_W-1:0] out_tdata;
  input wire out_tvalid;
  input wire out_tready;
  input wire out_tlast;
  input wire [MCH_OUT_USER_W-1:0] out_tuser;
  input wire done_valid;
  input wire held_valid;
  input wire flush_valid;
  input wire credit;
  input wire [QUEUE_AW:0] flight_count;
  input wire [QUEUE_AW:0] queue_count;
  input wire queue_push;
  input wire queue_pop;

  int tlast_seen;
  int done_seen;

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // nothing moves in reset
  reset_quiet :
  assert property (@(posedge clk)
      !rst_n && reset_applied |-> !out_tvalid && !(in_valid && in_ready) && !done_valid);

  // a beat is held until taken
  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && !out_tready |=> out_tvalid && $stable(out_tdata) && $stable(out_tlast) &&
      $stable(out_tuser));

  out_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid |-> !$isunknown({out_tdata, out_tlast, out_tuser}));

  // the terminator carries no data and ends the burst
  terminator_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && out_tuser[MCH_OUT_USER_TERMINATOR] |-> out_tlast && out_tdata == '0 &&
      !out_tuser[MCH_OUT_USER_BURST_FIRST]);

  // a bin enters only on credit, and the queue holds every item in flight
  input_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> credit);

  flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flight_count <= QUEUE_DEPTH);

  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(queue_push && !queue_pop && queue_count == QUEUE_DEPTH));

  queue_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= flight_count);

  // the second item of a burst end takes a cycle of its own
  flush_blocks_input :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> !in_ready && held_valid);

  // every tlast beat is followed by its done pulse in the next cycle
  done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && out_tready && out_tlast |=> done_valid);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlast_seen <= 0;
      done_seen <= 0;
    end else begin
      if (out_tvalid && out_tready && out_tlast) tlast_seen <= tlast_seen + 1;
      if (done_valid) done_seen <= done_seen + 1;
    end
  end

  // silent bursts add done pulses without beats, never the other way round
  done_covers_last :
  assert property (@(posedge clk) disable iff (!rst_n) done_seen + 1 >= tlast_seen);

endmodule
