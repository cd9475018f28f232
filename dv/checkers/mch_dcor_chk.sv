// Bound checker of the double correlator: window life cycle, one hold and one decision per arm
module mch_dcor_chk (
    clk,
    rst_n,
    dcor_arm_valid,
    dcor_abort_valid,
    dcor_hold_valid,
    dcor_dec_valid,
    dcor_dec_found,
    dcor_dec_timing,
    dcor_dec_peak,
    dcor_dec_lags,
    dcor_dec_flags,
    state_q,
    beat_valid_s1,
    beat_first_s1,
    curve_scan_valid,
    lag_scan_valid_q
);

  `include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire dcor_arm_valid;
  input wire dcor_abort_valid;
  input wire dcor_hold_valid;
  input wire dcor_dec_valid;
  input wire dcor_dec_found;
  input wire [MCH_TIME_W-1:0] dcor_dec_timing;
  input wire [MCH_PEAK_W-1:0] dcor_dec_peak;
  input wire [3*2*MCH_LAGACC_W-1:0] dcor_dec_lags;
  input wire [MCH_FLAGS_W-1:0] dcor_dec_flags;
  input wire [3:0] state_q;
  input wire beat_valid_s1;
  input wire beat_first_s1;
  input wire curve_scan_valid;
  input wire lag_scan_valid_q;

  localparam [3:0] StIdle = 4'd0;
  localparam [3:0] StArm = 4'd1;
  localparam [3:0] StSetup = 4'd2;
  localparam [3:0] StScan = 4'd6;
  localparam [3:0] StLag = 4'd8;
  localparam [3:0] StFinish = 4'd9;

  reg [1:0] decisions;
  reg [1:0] holds;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decisions <= 2'd0;
      holds <= 2'd0;
    end else if (dcor_arm_valid) begin
      decisions <= 2'd0;
      holds <= 2'd0;
    end else begin
      if (dcor_dec_valid && decisions != 2'd3) decisions <= decisions + 1'b1;
      if (dcor_hold_valid && holds != 2'd3) holds <= holds + 1'b1;
    end
  end

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !dcor_dec_valid && !dcor_hold_valid);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_q <= StFinish);

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) decisions <= 2'd1);

  a_one_hold :
  assert property (@(posedge clk) disable iff (!rst_n) holds <= 2'd1);

  a_hold_before_decision :
  assert property (@(posedge clk) disable iff (!rst_n) dcor_hold_valid |-> decisions == 2'd0);

  a_decision_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dcor_dec_valid |-> state_q == StIdle);

  // the detector's latency covers the setup, so a first beat never meets it
  a_setup_before_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == StArm || state_q == StSetup) |-> !(beat_valid_s1 && beat_first_s1));

  // a read never lands after the window closed
  a_scan_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) curve_scan_valid |-> state_q == StScan);

  a_lag_read_in_lag :
  assert property (@(posedge clk) disable iff (!rst_n) lag_scan_valid_q |-> state_q == StLag);

  a_timeout_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    dcor_dec_valid && !dcor_dec_found |-> dcor_dec_timing == 0 && dcor_dec_lags == 0);

  a_decision_known :
  assert property (@(posedge clk) disable iff (!rst_n) dcor_dec_valid |-> !$isunknown(
      {dcor_dec_found, dcor_dec_timing, dcor_dec_peak, dcor_dec_lags, dcor_dec_flags}
  ));

endmodule
