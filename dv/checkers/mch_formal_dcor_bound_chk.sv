// Double correlator: decision bound after the beat that ends the last pass, the arming guard, and their rules
module mch_formal_dcor_bound_chk #(
    parameter integer TIME_W = 64,
    parameter integer IDX_W = 14,
    parameter integer REL_W = 25,
    parameter integer DPOS_W = 24,
    parameter integer SPAN_W = 12,
    parameter integer CP_W = 11,
    parameter integer WIN_W = 12,
    parameter integer PAIRS_W = 3,
    parameter integer NLOG2_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] state,
    input logic [2:0] setup_count,
    input logic arm_valid,
    input logic [TIME_W-1:0] arm_open,
    input logic abort_hit,
    input logic dec_valid,
    input logic detected,
    input logic pass_done,
    input logic div_busy,
    input logic div_start,
    input logic div_done,
    input logic div_ready,
    input logic rec_pending,
    input logic met_valid,
    input logic [TIME_W-1:0] met_time,
    input logic beat_take,
    input logic [TIME_W-1:0] beat_time,
    input logic [TIME_W-1:0] base,
    input logic [REL_W-1:0] end_rel,
    input logic [NLOG2_W-1:0] nlog2,
    input logic [CP_W-1:0] cp,
    input logic [WIN_W-1:0] win,
    input logic [PAIRS_W-1:0] pairs,
    input logic [SPAN_W-1:0] span,
    input logic [IDX_W-1:0] range,
    input logic [DPOS_W-1:0] delta
);

  localparam logic [3:0] StIdle = 4'd0;
  localparam logic [3:0] StArm = 4'd1;
  localparam logic [3:0] StSetup = 4'd2;
  localparam logic [3:0] StWait = 4'd3;
  localparam logic [3:0] StStream = 4'd4;
  localparam logic [3:0] StFinish = 4'd9;
  localparam int CountW = 13;
  localparam logic [TIME_W-1:0] TimeTop = {2'b11, {(TIME_W - 2) {1'b0}}};

  wire loaded = (state >= StSetup) && (state <= StFinish);
  wire geometry = (state >= StWait && state <= StFinish) || (state == StSetup && setup_count >= 3'd2);

  // A beat ends the pass at index L-1 of the last pass or past it, with the offset from the
  // base taken as a signed 64-bit number.
  wire [TIME_W-1:0] rel = beat_time - base;
  wire end_take = beat_take && !rel[TIME_W-1] &&
      (rel >= {{(TIME_W - REL_W) {1'b0}}, end_rel} - {{(TIME_W - 1) {1'b0}}, 1'b1});
  wire [CountW-1:0] scan_bound = ({1'b0, span} >> 1) + CountW'(36);
  wire [CountW-1:0] bound = (scan_bound > CountW'(51)) ? scan_bound : CountW'(51);

  logic waiting_q;
  logic [CountW-1:0] since_q;
  logic have_last_q;
  logic [TIME_W-1:0] last_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      since_q <= '0;
    end else if (arm_valid || abort_hit || dec_valid) begin
      waiting_q <= 1'b0;
      since_q <= '0;
    end else if (waiting_q) begin
      since_q <= (since_q == '1) ? since_q : since_q + 1'b1;
    end else if (end_take) begin
      waiting_q <= 1'b1;
      since_q <= CountW'(2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_last_q <= 1'b0;
      last_time_q <= '0;
    end else if (met_valid) begin
      have_last_q <= 1'b1;
      last_time_q <= met_time;
    end
  end

  // the bound
  a_decision_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_q |-> since_q <= bound);

  // Arming guard: a divide starts only from a pass end of the open window while it streams,
  // and an open window is marked ready only by that divide's done pulse.
  logic stream_end_q;
  logic own_started_q;
  logic own_done_q;
  wire window = (state != StIdle) && (state != StArm);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_end_q <= 1'b0;
      own_started_q <= 1'b0;
      own_done_q <= 1'b0;
    end else begin
      stream_end_q <= pass_done && (state == StStream) && !arm_valid && !abort_hit;
      if (state == StArm) begin
        own_started_q <= 1'b0;
        own_done_q <= 1'b0;
      end else if (div_start) begin
        own_started_q <= stream_end_q;
        own_done_q <= 1'b0;
      end else if (div_done && own_started_q) begin
        own_done_q <= 1'b1;
      end
    end
  end

  a_start_own :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> stream_end_q);
  a_ready_own :
  assert property (@(posedge clk) disable iff (!rst_n) window && div_ready |-> own_done_q);
  a_decision_own :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> own_done_q && !div_busy && !div_start);

  // the one rule left to the sender: no arming while the last arming's record is outstanding
  a_arm_record :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid |-> !rec_pending);

  // No decision before 51 cycles, and one whose peak is below the threshold exactly then. A
  // window refused by the reach has scanned its left edge first, so it may decide later.
  a_decision_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q && dec_valid |-> since_q >= CountW'(51) && (detected || since_q == CountW'(51)));

  // rules of the proofs: legal windows, passes apart, rising beat times below 2^62
  a_legal_size :
  assert property (@(posedge clk) disable iff (!rst_n) loaded |-> nlog2 >= 4'd8 && nlog2 <= 4'd12);
  a_legal_cp :
  assert property (@(posedge clk) disable iff (!rst_n)
      loaded |-> cp[2:0] == 3'd0 && cp >= CP_W'(16) && (CP_W + 2)'(cp) <= (13'd1 << (nlog2 - 4'd2)));
  a_legal_window :
  assert property (@(posedge clk) disable iff (!rst_n) loaded |-> win >= 1 && win <= 2048 && pairs >= 1 && pairs <= 5);
  a_passes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      geometry |-> delta < DPOS_W'(4194304) && (pairs == 3'd1 || DPOS_W'(range) <= delta));
  a_beat_times :
  assert property (@(posedge clk) disable iff (!rst_n)
      met_valid |-> (met_time & TimeTop) == '0 && (!have_last_q || met_time > last_time_q));
  a_open_time :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid |-> (arm_open & TimeTop) == '0);

endmodule
