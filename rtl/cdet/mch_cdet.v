// Coarse detector: multi-lag Schmidl-Cox metric over the enabled chains.
// Each chain's samples are first rescaled to undo the AGC loop's steps since the arming. Each
// chain keeps its taps at N/4, N/2, 3N/4 and N in one shift-word delay line; the taps feed exact
// running sums of three lag correlations and two energies, which are then normalised by a
// pipelined reciprocal. Arming clears the sums, and a tap not yet rewritten since the arming
// reads as zero, so stale RAM contents never reach the metric. A beat whose energy is below
// the window's floor gets a zero metric, so a DC residual is never a burst.
module mch_cdet (
    clk,
    rst_n,
    cdet_in_valid,
    cdet_in_time,
    cdet_in_data,
    cdet_in_offset,
    cdet_arm_valid,
    cdet_arm_ctx,
    cdet_arm_open,
    cdet_rec_req,
    cdet_rec_ctx,
    cdet_rec_grant,
    cdet_rec_valid,
    cdet_rec_data,
    cdet_met_valid,
    cdet_met_time,
    cdet_met_first,
    cdet_met_metric,
    cdet_met_lags
);

  `include "mch_all.vh"
  `include "mch_cond.vh"
  `include "mch_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire cdet_in_valid;
  input wire [MCH_TIME_W-1:0] cdet_in_time;
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] cdet_in_data;
  input wire [MCH_CHAINS*MCH_COND_OFFSET_W-1:0] cdet_in_offset;
  input wire cdet_arm_valid;
  input wire [MCH_CTX_W-1:0] cdet_arm_ctx;
  input wire [MCH_TIME_W-1:0] cdet_arm_open;
  output wire cdet_rec_req;
  output wire [MCH_CTX_W-1:0] cdet_rec_ctx;
  input wire cdet_rec_grant;
  input wire cdet_rec_valid;
  // The detector takes only the FFT size, the chain mask and the energy floor from the record.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCH_CTX_REC_W-1:0] cdet_rec_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire cdet_met_valid;
  output wire [MCH_TIME_W-1:0] cdet_met_time;
  output wire cdet_met_first;
  output wire [MCH_MET_W-1:0] cdet_met_metric;
  output wire [3*MCH_CPLX_W-1:0] cdet_met_lags;

  localparam integer AlignDepth = 3;

  reg arm_s1;
  reg [MCH_NLOG2_W-1:0] cfg_nlog2_q;
  reg [MCH_CHAINS-1:0] cfg_mask_q;
  reg [MCH_DET_FLOOR_W-1:0] cfg_floor_q;
  reg [MCH_ACQ_FLOOR_CHAINS_W-1:0] floor_chains_q;
  reg [MCH_ACQ_FLOOR_W-1:0] floor_den_q;
  reg first_pend_q;

  reg valid_s1;
  reg first_s1;
  reg [MCH_TIME_W-1:0] time_s1;
  reg [MCH_CHAINS*MCH_SAMPLE_W-1:0] data_s1;
  reg [MCH_CHAINS*MCH_COND_OFFSET_W-1:0] offset_s1;
  reg relatch_s1;
  reg [MCH_ACQ_COUNT_W-1:0] count_q;
  reg [MCH_ACQ_COUNT_W-1:0] pos_q;

  reg [AlignDepth-1:0] first_align_q;
  reg [MCH_TIME_W-1:0] time_align_q[0:AlignDepth-1];
  reg [MCH_ACQ_COUNT_W-1:0] count_align_q[0:AlignDepth-1];

  wire [MCH_ACQ_COUNT_W-1:0] size_n;
  wire [MCH_ACQ_COUNT_W-1:0] size_quarter;
  wire [MCH_ACQ_COUNT_W-1:0] pos_next;
  wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] data_masked;
  wire relatch_due;

  wire tap_valid;
  wire [MCH_CHAINS*MCH_ACQ_TAP_ENTRY_W-1:0] tap_old;
  wire [MCH_CHAINS*MCH_ACQ_TAP_ENTRY_W-1:0] tap_new;
  wire [MCH_ACQ_COUNT_W-1:0] count_b;
  wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] data_b;
  wire [MCH_ACQ_TAPS-1:0] tap_live;
  wire [MCH_CHAINS*MCH_ACQ_TAP_ENTRY_W-1:0] tap_gated;

  wire sums_valid;
  wire sums_first;
  wire [MCH_TIME_W-1:0] sums_time;
  wire [3*2*MCH_ACQ_ACC_W-1:0] sums_lags;
  wire [MCH_ACQ_ACC_W-1:0] sums_full;
  wire [MCH_ACQ_ACC_W-1:0] sums_half;

  // arming: the window's record is read at ctrl_arm_valid, and its arrival is the arming
  localparam integer CfgW = MCH_NLOG2_W + MCH_CHAINS + MCH_CP_W + MCH_DET_FLOOR_W;

  wire [CfgW-1:0] cfg_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire cfg_ready;
  wire [MCH_CTX_W-1:0] cfg_ctx;
  wire cfg_full;
  wire cfg_empty;
  wire cfg_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  mch_rec_client #(
      .DEPTH  (1),
      .FIELD_W(CfgW)
  ) u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .rec_take(cdet_arm_valid),
      .rec_take_ctx(cdet_arm_ctx),
      .rec_req(cdet_rec_req),
      .rec_ctx(cdet_rec_ctx),
      .rec_grant(cdet_rec_grant),
      .rec_valid(cdet_rec_valid),
      .rec_fields({
        cdet_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_DET_FLOOR+MCH_DET_FLOOR_LSB+:MCH_DET_FLOOR_W],
        cdet_rec_data[MCH_CTX_DESC_LSB+MCH_DESC_CP_LSB+:MCH_CP_W],
        cdet_rec_data[MCH_CTX_DESC_LSB+MCH_DESC_CHAINS_LSB+:MCH_CHAINS],
        cdet_rec_data[MCH_CTX_DESC_LSB+MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W]
      }),
      .rec_ready(cfg_ready),
      .rec_head(cfg_head),
      .rec_head_ctx(cfg_ctx),
      .rec_pop(arm_s1),
      .rec_full(cfg_full),
      .rec_empty(cfg_empty),
      .rec_pending(cfg_pending)
  );

  // relatch time R = O - (3N + 3CP) / 2 of the window being armed
  localparam integer BackW = MCH_ACQ_COUNT_W + 1;

  reg [MCH_TIME_W-1:0] open_pend_q;
  reg [MCH_TIME_W-1:0] relatch_time_q;
  reg relatch_pend_q;

  wire [MCH_NLOG2_W-1:0] head_nlog2 = cfg_head[0+:MCH_NLOG2_W];
  wire [MCH_CP_W-1:0] head_cp = cfg_head[MCH_NLOG2_W+MCH_CHAINS+:MCH_CP_W];
  wire [BackW-1:0] head_n = {{(BackW - 1) {1'b0}}, 1'b1} << head_nlog2;
  wire [BackW-1:0] head_cp_ext = {{(BackW - MCH_CP_W) {1'b0}}, head_cp};
  wire [BackW-1:0] reach_back = head_n + (head_n >> 1) + head_cp_ext + (head_cp_ext >> 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_s1 <= 1'b0;
      cfg_nlog2_q <= MCH_NLOG2_MIN[MCH_NLOG2_W-1:0];
      cfg_mask_q <= {MCH_CHAINS{1'b0}};
      open_pend_q <= {MCH_TIME_W{1'b0}};
      relatch_time_q <= {MCH_TIME_W{1'b0}};
      cfg_floor_q <= {MCH_DET_FLOOR_W{1'b0}};
      floor_chains_q <= {MCH_ACQ_FLOOR_CHAINS_W{1'b0}};
      floor_den_q <= {MCH_ACQ_FLOOR_W{1'b0}};
    end else begin
      arm_s1 <= cdet_rec_valid;
      if (cdet_arm_valid) begin
        open_pend_q <= cdet_arm_open;
      end
      if (arm_s1) begin
        cfg_nlog2_q <= head_nlog2;
        cfg_mask_q <= cfg_head[MCH_NLOG2_W+:MCH_CHAINS];
        relatch_time_q <= open_pend_q - {{(MCH_TIME_W - BackW) {1'b0}}, reach_back};
        cfg_floor_q <= cfg_head[MCH_NLOG2_W+MCH_CHAINS+MCH_CP_W+:MCH_DET_FLOOR_W];
      end
      floor_chains_q <= floor_times_chains(cfg_floor_q, cfg_mask_q);
      floor_den_q <= {{(MCH_ACQ_FLOOR_W - MCH_ACQ_FLOOR_CHAINS_W) {1'b0}}, floor_chains_q} << cfg_nlog2_q;
    end
  end

  // floor f times the number of enabled chains, as shifts of f
  function [MCH_ACQ_FLOOR_CHAINS_W-1:0] floor_times_chains;
    input [MCH_DET_FLOOR_W-1:0] floor_word;
    input [MCH_CHAINS-1:0] mask;
    reg [2:0] count;
    begin
      count = {2'b00, mask[0]} + {2'b00, mask[1]} + {2'b00, mask[2]} + {2'b00, mask[3]};
      floor_times_chains = (count[0] ? {2'b00, floor_word} : {MCH_ACQ_FLOOR_CHAINS_W{1'b0}}) +
                           (count[1] ? {1'b0, floor_word, 1'b0} : {MCH_ACQ_FLOOR_CHAINS_W{1'b0}}) +
                           (count[2] ? {floor_word, 2'b00} : {MCH_ACQ_FLOOR_CHAINS_W{1'b0}});
    end
  endfunction

  assign size_n = {{(MCH_ACQ_COUNT_W - 1) {1'b0}}, 1'b1} << cfg_nlog2_q;
  assign size_quarter = size_n >> 2;
  assign pos_next = (pos_q == size_quarter - 1'b1) ? {MCH_ACQ_COUNT_W{1'b0}} : pos_q + 1'b1;

  // input stage
  assign relatch_due = (cdet_in_time >= relatch_time_q);

  genvar chain;
  generate
    for (chain = 0; chain < MCH_CHAINS; chain = chain + 1) begin : g_mask
      assign data_masked[chain*MCH_SAMPLE_W+:MCH_SAMPLE_W] =
          cfg_mask_q[chain] ? cdet_in_data[chain*MCH_SAMPLE_W+:MCH_SAMPLE_W]
                            : {MCH_SAMPLE_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      relatch_s1 <= 1'b0;
      relatch_pend_q <= 1'b0;
      first_pend_q <= 1'b0;
      count_q <= {MCH_ACQ_COUNT_W{1'b0}};
      pos_q <= {MCH_ACQ_COUNT_W{1'b0}};
    end else if (arm_s1) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      relatch_s1 <= 1'b0;
      relatch_pend_q <= 1'b1;
      first_pend_q <= 1'b1;
      count_q <= {MCH_ACQ_COUNT_W{1'b0}};
      pos_q <= {MCH_ACQ_COUNT_W{1'b0}};
    end else begin
      valid_s1   <= cdet_in_valid;
      first_s1   <= cdet_in_valid & first_pend_q;
      relatch_s1 <= cdet_in_valid & relatch_pend_q & relatch_due;
      if (cdet_in_valid) begin
        first_pend_q <= 1'b0;
        if (relatch_due) begin
          relatch_pend_q <= 1'b0;
        end
      end
      if (valid_s1) begin
        pos_q <= pos_next;
        if (count_q < size_n) begin
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    time_s1   <= cdet_in_time;
    data_s1   <= data_masked;
    offset_s1 <= cdet_in_offset;
  end

  // delay-line alignment
  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_align_q <= {AlignDepth{1'b0}};
    end else begin
      first_align_q <= {first_align_q[AlignDepth-2:0], first_s1 & valid_s1};
    end
  end

  always @(posedge clk) begin
    time_align_q[0]  <= time_s1;
    count_align_q[0] <= count_q;
    for (stage = 1; stage < AlignDepth; stage = stage + 1) begin
      time_align_q[stage]  <= time_align_q[stage-1];
      count_align_q[stage] <= count_align_q[stage-1];
    end
  end

  // gain compensation, as deep as the alignment
  generate
    for (chain = 0; chain < MCH_CHAINS; chain = chain + 1) begin : g_comp
      mch_cdet_comp u_comp (
          .clk(clk),
          .rst_n(rst_n),
          .comp_in_valid(valid_s1),
          .comp_in_take(first_s1 | relatch_s1),
          .comp_in_data(data_s1[chain*MCH_SAMPLE_W+:MCH_SAMPLE_W]),
          .comp_in_offset(offset_s1[chain*MCH_COND_OFFSET_W+:MCH_COND_OFFSET_W]),
          .comp_out_data(data_b[chain*MCH_SAMPLE_W+:MCH_SAMPLE_W])
      );
    end
  endgenerate

  mch_acq_pairram #(
      .ENTRY_W(MCH_ACQ_TAP_ENTRY_W),
      .LANES(MCH_CHAINS),
      .DEPTH(MCH_ACQ_TAP_DEPTH),
      .AW(MCH_ACQ_TAP_AW)
  ) u_taps (
      .clk(clk),
      .rst_n(rst_n),
      .pr_restart(arm_s1),
      .pr_req_valid(valid_s1),
      .pr_req_addr(pos_q[MCH_ACQ_TAP_AW:1]),
      .pr_req_odd(pos_q[0]),
      .pr_req_start(1'b0),
      // The line wraps after an odd entry, and a run ends only at a restart.
      .pr_req_last(1'b0),
      .pr_out_valid(tap_valid),
      .pr_out_old(tap_old),
      .pr_new(tap_new),
      .pr_scan_valid(1'b0),
      .pr_scan_addr({MCH_ACQ_TAP_AW{1'b0}}),
      // The delay line is never scanned.
      /* verilator lint_off PINCONNECTEMPTY */
      .pr_scan_data(),
      .pr_idle()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign count_b = count_align_q[AlignDepth-1];

  // tap gating
  genvar tap;
  generate
    for (tap = 0; tap < MCH_ACQ_TAPS; tap = tap + 1) begin : g_live
      assign tap_live[tap] = (count_b >= (size_quarter * (tap + 1)));
    end
    for (chain = 0; chain < MCH_CHAINS; chain = chain + 1) begin : g_tap
      assign tap_new[chain*MCH_ACQ_TAP_ENTRY_W+:MCH_ACQ_TAP_ENTRY_W] = {
        tap_old[chain*MCH_ACQ_TAP_ENTRY_W+:(MCH_ACQ_TAPS-1)*MCH_SAMPLE_W],
        data_b[chain*MCH_SAMPLE_W+:MCH_SAMPLE_W]
      };
      for (tap = 0; tap < MCH_ACQ_TAPS; tap = tap + 1) begin : g_gate
        assign tap_gated[chain*MCH_ACQ_TAP_ENTRY_W+tap*MCH_SAMPLE_W+:MCH_SAMPLE_W] =
            tap_live[tap] ? tap_old[chain*MCH_ACQ_TAP_ENTRY_W+tap*MCH_SAMPLE_W+:MCH_SAMPLE_W]
                          : {MCH_SAMPLE_W{1'b0}};
      end
    end
  endgenerate

  mch_cdet_corr u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .corr_in_valid(tap_valid),
      .corr_in_first(first_align_q[AlignDepth-1]),
      .corr_in_time(time_align_q[AlignDepth-1]),
      .corr_in_data(data_b),
      .corr_in_taps(tap_gated),
      .corr_out_valid(sums_valid),
      .corr_out_first(sums_first),
      .corr_out_time(sums_time),
      .corr_out_lags(sums_lags),
      .corr_out_full(sums_full),
      .corr_out_half(sums_half)
  );

  mch_cdet_norm u_norm (
      .clk(clk),
      .rst_n(rst_n),
      .norm_in_valid(sums_valid),
      .norm_in_first(sums_first),
      .norm_in_time(sums_time),
      .norm_in_lags(sums_lags),
      .norm_in_full(sums_full),
      .norm_in_half(sums_half),
      .norm_in_floor(floor_den_q),
      .norm_out_valid(cdet_met_valid),
      .norm_out_first(cdet_met_first),
      .norm_out_time(cdet_met_time),
      .norm_out_metric(cdet_met_metric),
      .norm_out_lags(cdet_met_lags)
  );

endmodule
