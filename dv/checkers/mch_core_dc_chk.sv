// Bound checker of the DC freeze between the controller and the conditioner: a window freezes
// after the slot with its snapshot time, and its bound burst stays frozen from then on.
module mch_core_dc_chk (
    clk,
    rst_n,
    snap_valid,
    snap_time,
    close,
    bound_hold,
    slot,
    slot_time,
    pending,
    pending_time,
    freeze
);

  `include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire snap_valid;
  input wire [MCH_TIME_W-1:0] snap_time;
  input wire close;
  input wire bound_hold;
  input wire slot;
  input wire [MCH_TIME_W-1:0] slot_time;
  input wire pending;
  input wire [MCH_TIME_W-1:0] pending_time;
  input wire freeze;

  // Sample times that jump move the snapshot slot by design, so the exact-slot checks stop
  // at the first jump after reset.
  reg seen_q;
  reg jumped_q;
  reg [MCH_TIME_W-1:0] last_q;
  reg bound_hold_q;

  wire jump_now = slot & seen_q & (slot_time != last_q + 1'b1);
  wire steady = ~jumped_q & ~jump_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      jumped_q <= 1'b0;
      last_q <= '0;
      bound_hold_q <= 1'b0;
    end else begin
      bound_hold_q <= bound_hold;
      if (slot) begin
        seen_q <= 1'b1;
        last_q <= slot_time;
        if (jump_now) jumped_q <= 1'b1;
      end
    end
  end

  // A snapshot time that had passed when it arrived freezes at the first slot compared with
  // it, and any other at the slot with that time.
  reg passed_q;
  reg compared_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q   <= 1'b0;
      compared_q <= 1'b0;
    end else if (snap_valid) begin
      passed_q   <= seen_q & (snap_time <= (slot ? slot_time : last_q));
      compared_q <= 1'b0;
    end else if (slot && pending) begin
      compared_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      slot && pending && slot_time >= pending_time && steady |->
      slot_time == pending_time || (passed_q && !compared_q))
  else $error("core: DC freeze started past its snapshot slot");


  // a bound burst's hold starts only where its window's freeze ends
  assert property (@(posedge clk) disable iff (!rst_n) bound_hold && !bound_hold_q |-> close)
  else $error("core: DC hold of a bound burst rose without its window's close");
  assert property (@(posedge clk) disable iff (!rst_n)
      bound_hold && !bound_hold_q && !jumped_q |-> freeze && !pending)
  else $error("core: bound burst's DC hold did not take over its window's freeze");

endmodule
