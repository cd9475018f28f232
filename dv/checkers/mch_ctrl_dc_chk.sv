// Bound checker of the controller's DC snapshot time and close
module mch_ctrl_dc_chk (
    clk,
    rst_n,
    arm_valid,
    arm_open,
    arm_time,
    win_sym,
    closing,
    dc_hold,
    snap_valid,
    snap_time,
    snap_old,
    close
);

  `include "mch_all.vh"
  `include "mch_ctrl.vh"

  input wire clk;
  input wire rst_n;
  input wire arm_valid;
  input wire [MCH_TIME_W-1:0] arm_open;
  input wire [MCH_TIME_W-1:0] arm_time;
  input wire [MCH_BIN_W:0] win_sym;
  input wire closing;
  input wire dc_hold;
  input wire snap_valid;
  input wire [MCH_TIME_W-1:0] snap_time;
  input wire snap_old;
  input wire close;

  function automatic [MCH_TIME_W-1:0] snap_of(input [MCH_TIME_W-1:0] open,
                                              input [MCH_TIME_W-1:0] arm, input [MCH_BIN_W:0] sym);
    reg [  MCH_TIME_W:0] back;
    reg [MCH_TIME_W-1:0] floor;
    begin
      back = {1'b0, open} - 2 * sym - MCH_DC_SNAP_AHEAD;
      floor = arm + MCH_DC_SNAP_AHEAD;
      snap_of = (!back[MCH_TIME_W] && back[MCH_TIME_W-1:0] > floor) ? back[MCH_TIME_W-1:0] : floor;
    end
  endfunction

  // the older estimate when the arm-time term is at least the first term, or the first is negative
  function automatic old_of(input [MCH_TIME_W-1:0] open, input [MCH_TIME_W-1:0] arm,
                            input [MCH_BIN_W:0] sym);
    reg [MCH_TIME_W:0] back;
    begin
      back = {1'b0, open} - 2 * sym - MCH_DC_SNAP_AHEAD;
      old_of = back[MCH_TIME_W] || back[MCH_TIME_W-1:0] <= arm + MCH_DC_SNAP_AHEAD;
    end
  endfunction

  reg [2:0] arm_q;
  reg [1:0] closing_q;
  reg [MCH_TIME_W-1:0] expect_q[0:2];
  reg [2:0] expect_old_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q <= 3'b000;
      closing_q <= 2'b00;
    end else begin
      arm_q <= {arm_q[1:0], arm_valid};
      closing_q <= {closing_q[0], closing};
    end
  end

  always @(posedge clk) begin
    expect_q[0] <= snap_of(arm_open, arm_time, win_sym);
    expect_q[1] <= expect_q[0];
    expect_q[2] <= expect_q[1];
    expect_old_q <= {expect_old_q[1:0], old_of(arm_open, arm_time, win_sym)};
  end

  // the snapshot time follows each arming by three cycles
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid == arm_q[2])
  else $error("ctrl: DC snapshot pulse not three cycles after an arming");
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid |-> snap_time == expect_q[2])
  else $error("ctrl: DC snapshot time is not max(open - 2(N + CP) - 32, T + 32)");
  assert property (@(posedge clk) disable iff (!rst_n) snap_valid |-> snap_old == expect_old_q[2])
  else $error("ctrl: DC snapshot old bit is not set exactly when T + 32 governs");

  // the close follows each window's closing by two cycles
  assert property (@(posedge clk) disable iff (!rst_n) close == closing_q[1])
  else $error("ctrl: DC close not two cycles after the window closed");

  // the DC hold rises only with a close
  reg dc_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dc_hold_q <= 1'b0;
    else dc_hold_q <= dc_hold;
  end

  assert property (@(posedge clk) disable iff (!rst_n) dc_hold && !dc_hold_q |-> close)
  else $error("ctrl: DC hold rose without a close");

endmodule
