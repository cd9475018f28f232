// Bound checker of the double correlator: window life cycle, one hold and one decision per arm,
// and the reach test of a found window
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
    lag_scan_valid_q,
    lead_q,
    cp_q,
    win_q,
    span_q,
    pairs_q,
    thr_det_q,
    reach_low_q,
    reach_high_q,
    first_pass,
    first_index,
    have_peak,
    peak,
    peak_index,
    left_index,
    right_index,
    stream_curve,
    stream_window,
    stream_index,
    stream_value,
    scan_data_valid,
    scan_data_addr,
    scan_data
);

  `include "mch_all.vh"
  `include "mch_acq.vh"

  localparam integer IdxW = MCH_ACQ_IDX_W;
  localparam integer ValueW = MCH_ACQ_T_W;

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
  input wire [MCH_ARM_LEAD_W-1:0] lead_q;
  input wire [MCH_CP_W-1:0] cp_q;
  input wire [MCH_WIN_W-1:0] win_q;
  input wire [MCH_SPAN_W-1:0] span_q;
  input wire [MCH_PAIRS_W-1:0] pairs_q;
  input wire [ValueW-1:0] thr_det_q;
  input wire [IdxW-1:0] reach_low_q;
  input wire [IdxW-1:0] reach_high_q;
  input wire [MCH_ACQ_PASS_W-1:0] first_pass;
  input wire [IdxW-1:0] first_index;
  input wire have_peak;
  input wire [ValueW-1:0] peak;
  input wire [IdxW-1:0] peak_index;
  input wire [IdxW-1:0] left_index;
  input wire [IdxW-1:0] right_index;
  input wire stream_curve;
  input wire stream_window;
  input wire [IdxW-1:0] stream_index;
  input wire [ValueW-1:0] stream_value;
  input wire scan_data_valid;
  input wire [MCH_ACQ_CURVE_AW-1:0] scan_data_addr;
  input wire [2*ValueW-1:0] scan_data;

  localparam [3:0] StIdle = 4'd0;
  localparam [3:0] StArm = 4'd1;
  localparam [3:0] StSetup = 4'd2;
  localparam [3:0] StWait = 4'd3;
  localparam [3:0] StPrep = 4'd5;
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

  // The reach, from the checker's own arithmetic: span - min(CP, lead + 16, span - 1) to
  // span + W' - 1 + min(CP, span - 1).
  int reach_left;
  int reach_right;
  int reach_low;
  int reach_high;
  always_comb begin
    reach_left = int'(cp_q);
    if (int'(lead_q) + MCH_REACH_EARLY < reach_left) reach_left = int'(lead_q) + MCH_REACH_EARLY;
    if (int'(span_q) - 1 < reach_left) reach_left = int'(span_q) - 1;
    reach_right = int'(cp_q);
    if (int'(span_q) - 1 < reach_right) reach_right = int'(span_q) - 1;
    reach_low = int'(span_q) - reach_left;
    reach_high = int'(span_q) + int'(win_q) - 1 + reach_right;
  end

  a_reach_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q >= StWait && state_q <= StFinish |->
        int'(reach_low_q) == reach_low && int'(reach_high_q) == reach_high);

  // Own view of the last pass: the first maximum over the window, the first position past the
  // reach above it, and the highest scanned position before the reach above it.
  logic own_have_q;
  logic [ValueW-1:0] own_peak_q;
  logic [IdxW-1:0] own_index_q;
  logic right_above_q;
  logic [IdxW-1:0] right_above_index_q;
  logic left_above_q;
  int left_above_index_q;

  function automatic logic written(int position);
    return (first_pass != pairs_q - 1'b1) || (position >= int'(first_index));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_have_q <= 1'b0;
      own_peak_q <= '0;
      own_index_q <= '0;
      right_above_q <= 1'b0;
      right_above_index_q <= '0;
    end else if (dcor_arm_valid) begin
      own_have_q <= 1'b0;
      right_above_q <= 1'b0;
    end else if (stream_curve) begin
      if (stream_window && (!own_have_q || stream_value > own_peak_q)) begin
        own_have_q <= 1'b1;
        own_peak_q <= stream_value;
        own_index_q <= stream_index;
        right_above_q <= 1'b0;
      end else if (own_have_q && !right_above_q && int'(stream_index) > reach_high &&
                   stream_value > own_peak_q) begin
        right_above_q <= 1'b1;
        right_above_index_q <= stream_index;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    logic above;
    int highest;
    int position;
    logic [ValueW-1:0] value;
    if (!rst_n) begin
      left_above_q <= 1'b0;
      left_above_index_q <= 0;
    end else if (dcor_arm_valid || state_q == StPrep) begin
      left_above_q <= 1'b0;
    end else if (scan_data_valid) begin
      above = left_above_q;
      highest = left_above_index_q;
      for (int entry = 0; entry < 2; entry++) begin
        position = 2 * int'(scan_data_addr) + entry;
        value = written(position) ? scan_data[entry*ValueW+:ValueW] : '0;
        if (position < reach_low && position >= int'(own_index_q) - int'(span_q) &&
            value > own_peak_q && (!above || position > highest)) begin
          above = 1'b1;
          highest = position;
        end
      end
      left_above_q <= above;
      left_above_index_q <= highest;
    end
  end

  a_own_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == StPrep && have_peak |-> own_have_q && own_peak_q == peak && own_index_q == peak_index);

  // A tested position, Lf .. ip - 1 or ip + 1 .. R, never lies outside the reach above the peak
  // of a found window, and a window with none is found whenever its peak meets the threshold.
  wire reach_fail = (left_above_q && left_above_index_q >= int'(left_index)) ||
                    (right_above_q && right_above_index_q <= right_index);

  a_reach_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    dcor_dec_valid && dcor_dec_found |-> !reach_fail);

  a_reach_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    dcor_dec_valid && have_peak && peak >= thr_det_q && !reach_fail |-> dcor_dec_found);

endmodule
