// Bound checker of the coarse detector: beat accounting, first marker, tap counter, metric bound, energy floor
module mch_cdet_chk (
    clk,
    rst_n,
    cdet_in_valid,
    cdet_arm_valid,
    cdet_met_valid,
    cdet_met_first,
    cdet_met_time,
    cdet_met_metric,
    cdet_met_lags,
    count_q,
    size_n,
    sums_valid,
    sums_first,
    sums_full,
    sums_half,
    cfg_nlog2_q,
    cfg_mask_q,
    cfg_floor_q,
    rec_pending
);

  `include "mch_all.vh"
  `include "mch_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire cdet_in_valid;
  input wire cdet_arm_valid;
  input wire cdet_met_valid;
  input wire cdet_met_first;
  input wire [MCH_TIME_W-1:0] cdet_met_time;
  input wire [MCH_MET_W-1:0] cdet_met_metric;
  input wire [3*MCH_CPLX_W-1:0] cdet_met_lags;
  input wire [MCH_ACQ_COUNT_W-1:0] count_q;
  input wire [MCH_ACQ_COUNT_W-1:0] size_n;
  input wire sums_valid;
  input wire sums_first;
  input wire [MCH_ACQ_ACC_W-1:0] sums_full;
  input wire [MCH_ACQ_ACC_W-1:0] sums_half;
  input wire [MCH_NLOG2_W-1:0] cfg_nlog2_q;
  input wire [MCH_CHAINS-1:0] cfg_mask_q;
  input wire [MCH_DET_FLOOR_W-1:0] cfg_floor_q;
  input wire rec_pending;

  // largest metric: three lags of at most den each, less the magnitude error
  localparam integer MetricBound = 198500;

  reg armed;
  reg [1:0] firsts;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed  <= 1'b0;
      firsts <= 2'd0;
    end else if (cdet_arm_valid) begin
      armed  <= 1'b1;
      firsts <= 2'd0;
    end else if (cdet_met_valid && cdet_met_first && firsts != 2'd3) begin
      firsts <= firsts + 1'b1;
    end
  end

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !cdet_met_valid);

  a_beat_has_sample :
  assert property (@(posedge clk) disable iff (!rst_n) cdet_met_valid |-> $past(
      cdet_in_valid, MCH_ACQ_CDET_LATENCY
  ));

  a_first_after_arm :
  assert property (@(posedge clk) disable iff (!rst_n) cdet_met_valid && cdet_met_first |-> armed);

  a_one_first_per_arm :
  assert property (@(posedge clk) disable iff (!rst_n) firsts <= 2'd1);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= size_n);

  a_metric_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    cdet_met_valid |-> cdet_met_metric <= MetricBound);

  // Energy floor: the floor f C N of the configuration is taken at its first beat into the
  // normalisation, and a beat whose denominator lies below it leaves as zeros.
  localparam integer NormDepth = 12;
  logic [63:0] floor_den;
  logic [63:0] beat_floor;
  logic [NormDepth-1:0] below_q;
  logic [63:0] den;

  always_comb begin
    den = (64'(sums_half) << 1) > 64'(sums_full) ? (64'(sums_half) << 1) : 64'(sums_full);
    beat_floor = (sums_valid && sums_first) ?
        64'(cfg_floor_q) * 64'($countones(cfg_mask_q)) * (64'd1 << cfg_nlog2_q) : floor_den;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_den <= 0;
      below_q <= '0;
    end else begin
      floor_den <= beat_floor;
      below_q <= {below_q[NormDepth-2:0], sums_valid && (den < beat_floor)};
    end
  end

  a_floor_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    cdet_met_valid && below_q[NormDepth-1] |-> cdet_met_metric == '0 && cdet_met_lags == '0);

  // no arming while the record of the previous one is outstanding
  a_arm_record :
  assert property (@(posedge clk) disable iff (!rst_n) cdet_arm_valid |-> !rec_pending);

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) cdet_met_valid |-> !$isunknown(
      {cdet_met_first, cdet_met_time, cdet_met_metric, cdet_met_lags}
  ));

endmodule
