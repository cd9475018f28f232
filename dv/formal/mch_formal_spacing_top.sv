// Double correlator and fractional estimator as the core wires them, driven by the controller's
// window rules, for the prover: a decision reaches the controller at least 8 cycles after the last
// capture, at most once per capture, and only while the window is armed or the abort guard runs
module mch_formal_spacing_top (
    clk,
    rst_n,
    met_valid,
    met_time,
    met_first,
    met_metric,
    met_lags,
    rec_grant,
    rec_valid,
    rec_data,
    cap_req,
    cap_fire,
    cap_ctx,
    arm_open,
    arm_late,
    arm_lead,
    abort_req,
    burst_abort,
    burst_ctx
);

  `include "mch_all.vh"
  `include "mch_acq.vh"
  `include "mch_ctrl.vh"

  input wire clk;
  input wire rst_n;
  input wire met_valid;
  input wire [MCH_TIME_W-1:0] met_time;
  input wire met_first;
  input wire [MCH_MET_W-1:0] met_metric;
  input wire [3*MCH_CPLX_W-1:0] met_lags;
  input wire rec_grant;
  input wire rec_valid;
  input wire [MCH_CTX_REC_W-1:0] rec_data;
  input wire cap_req;
  input wire cap_fire;
  input wire [MCH_CTX_W-1:0] cap_ctx;
  input wire [MCH_TIME_W-1:0] arm_open;
  input wire arm_late;
  input wire [MCH_ARM_LEAD_W-1:0] arm_lead;
  input wire abort_req;
  input wire burst_abort;
  input wire [MCH_CTX_W-1:0] burst_ctx;

  localparam integer GuardW = MCH_ABORT_GUARD_W + 1;
  localparam [GuardW-1:0] Guard = MCH_ABORT_GUARD;
  localparam [3:0] ArmLat = MCH_ARM_LAT;
  localparam [3:0] DecisionGap = 4'd8;
  localparam [5:0] FracLast = MCH_ACQ_FRAC_LATENCY;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // controller's window: capture, commit after MCH_ARM_LAT cycles, close at a counted decision,
  // at an INVALID or LATE commit or at a window abort, which starts the guard
  reg win_active_q;
  reg armed_q;
  reg [MCH_CTX_W-1:0] win_ctx_q;
  reg [3:0] check_q;
  reg [GuardW-1:0] guard_q;
  reg fire_q;
  reg win_abort_q;
  reg abort_pulse_q;
  reg [MCH_CTX_W-1:0] abort_ctx_q;

  wire dcor_dec_valid;
  wire [MCH_CTX_W-1:0] dcor_dec_ctx;
  wire frac_dec_valid;
  wire [MCH_CTX_W-1:0] frac_dec_ctx;

  wire guard_idle = (guard_q == {GuardW{1'b0}});
  wire capture = cap_req && !win_active_q && guard_idle;
  wire commit = win_active_q && !armed_q && (check_q == ArmLat);
  wire arm_valid = commit && fire_q;
  wire dec_hit = frac_dec_valid && armed_q && (frac_dec_ctx == win_ctx_q);
  wire abort_fire = abort_req && armed_q && !dec_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_active_q <= 1'b0;
      armed_q <= 1'b0;
      win_ctx_q <= {MCH_CTX_W{1'b0}};
      check_q <= 4'd0;
      guard_q <= {GuardW{1'b0}};
      fire_q <= 1'b0;
      abort_pulse_q <= 1'b0;
      win_abort_q <= 1'b0;
      abort_ctx_q <= {MCH_CTX_W{1'b0}};
    end else begin
      if (capture) begin
        win_active_q <= 1'b1;
        win_ctx_q <= cap_ctx;
        fire_q <= cap_fire;
        check_q <= 4'd1;
      end else if (commit) begin
        armed_q <= fire_q;
        win_active_q <= fire_q;
      end else if (win_active_q && !armed_q) begin
        check_q <= check_q + 4'd1;
      end else if (dec_hit || abort_fire) begin
        win_active_q <= 1'b0;
        armed_q <= 1'b0;
      end
      if (abort_fire) begin
        guard_q <= Guard;
      end else if (!guard_idle) begin
        guard_q <= guard_q - 1'b1;
      end
      abort_pulse_q <= abort_fire || burst_abort;
      win_abort_q <= abort_fire;
      abort_ctx_q <= abort_fire ? win_ctx_q : burst_ctx;
    end
  end

  // units under proof
  wire [MCH_TIME_W-1:0] dec_timing;
  wire [MCH_PEAK_W-1:0] dec_peak;
  wire [3*2*MCH_LAGACC_W-1:0] dec_lags;
  wire [MCH_FLAGS_W-1:0] dec_flags;
  wire [MCH_FCFG_W-1:0] dec_cfg;
  wire dec_found;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rec_req;
  wire [MCH_CTX_W-1:0] rec_ctx;
  wire hold_valid;
  wire [MCH_CTX_W-1:0] hold_ctx;
  wire [MCH_STATUS_W-1:0] frac_status;
  wire [MCH_TIME_W-1:0] frac_timing;
  wire [MCH_PEAK_W-1:0] frac_peak;
  wire [MCH_FRAC_W-1:0] frac_frac;
  wire [MCH_FLAGS_W-1:0] frac_flags;
  /* verilator lint_on UNUSEDSIGNAL */

  mch_dcor u_dcor (
      .clk(clk),
      .rst_n(rst_n),
      .dcor_met_valid(met_valid),
      .dcor_met_time(met_time),
      .dcor_met_first(met_first),
      .dcor_met_metric(met_metric),
      .dcor_met_lags(met_lags),
      .dcor_arm_valid(arm_valid),
      .dcor_arm_ctx(win_ctx_q),
      .dcor_arm_open(arm_open),
      .dcor_arm_late(arm_late),
      .dcor_arm_lead(arm_lead),
      .dcor_abort_valid(abort_pulse_q),
      .dcor_abort_ctx(abort_ctx_q),
      .dcor_rec_req(rec_req),
      .dcor_rec_ctx(rec_ctx),
      .dcor_rec_grant(rec_grant),
      .dcor_rec_valid(rec_valid),
      .dcor_rec_data(rec_data),
      .dcor_hold_valid(hold_valid),
      .dcor_hold_ctx(hold_ctx),
      .dcor_dec_valid(dcor_dec_valid),
      .dcor_dec_ctx(dcor_dec_ctx),
      .dcor_dec_found(dec_found),
      .dcor_dec_timing(dec_timing),
      .dcor_dec_peak(dec_peak),
      .dcor_dec_lags(dec_lags),
      .dcor_dec_flags(dec_flags),
      .dcor_dec_cfg(dec_cfg)
  );

  mch_frac u_frac (
      .clk(clk),
      .rst_n(rst_n),
      .frac_in_valid(dcor_dec_valid),
      .frac_in_ctx(dcor_dec_ctx),
      .frac_in_found(dec_found),
      .frac_in_timing(dec_timing),
      .frac_in_peak(dec_peak),
      .frac_in_lags(dec_lags),
      .frac_in_flags(dec_flags),
      .frac_in_cfg(dec_cfg),
      .frac_dec_valid(frac_dec_valid),
      .frac_dec_ctx(frac_dec_ctx),
      .frac_dec_status(frac_status),
      .frac_dec_timing(frac_timing),
      .frac_dec_peak(frac_peak),
      .frac_dec_frac(frac_frac),
      .frac_dec_flags(frac_flags)
  );

  // ghost: cycles since the last capture, a decision since it, and a double correlator decision
  // since the last arming
  reg captured_q;
  reg [5:0] since_cap_q;
  reg dec_seen_q;
  reg decided_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_q <= 1'b0;
      since_cap_q <= 6'd0;
      dec_seen_q <= 1'b0;
      decided_q <= 1'b0;
    end else begin
      if (capture) begin
        captured_q  <= 1'b1;
        since_cap_q <= 6'd1;
        dec_seen_q  <= 1'b0;
      end else begin
        if (captured_q && since_cap_q != 6'd63) begin
          since_cap_q <= since_cap_q + 6'd1;
        end
        if (frac_dec_valid) begin
          dec_seen_q <= 1'b1;
        end
      end
      if (arm_valid) begin
        decided_q <= 1'b0;
      end else if (dcor_dec_valid) begin
        decided_q <= 1'b1;
      end
    end
  end

  wire dcor_idle = (u_dcor.state_q == 4'd0);
  wire frac_busy = u_frac.busy_q;
  wire [5:0] frac_step = u_frac.step_q;
  wire [GuardW-1:0] frac_left = {{(GuardW - 6) {1'b0}}, FracLast - frac_step};

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (rst_n && !init_q) begin
      // A burst abort names the head of the read queue, a bound burst, never the armed window.
      if (burst_abort) begin
        assume (!abort_fire);
        assume (!armed_q || burst_ctx != win_ctx_q);
      end

      // the decision rules of ctx_arb.sby and ctrl_tail.sby
      if (frac_dec_valid) begin
        assert (captured_q && since_cap_q >= {2'b00, DecisionGap} && !dec_seen_q);
        assert (armed_q || !guard_idle);
        assert (!capture);
      end

`ifndef MCH_FORMAL_NO_LEMMAS
      // strengthening invariants: the controller's window
      assert (check_q <= ArmLat);
      if (!captured_q) begin
        assert (!win_active_q && guard_idle && !win_abort_q && since_cap_q == 6'd0);
        assert (dcor_idle && !dcor_dec_valid && !frac_busy && !frac_dec_valid);
      end
      assert (!win_active_q || guard_idle);
      assert (!armed_q || win_active_q);
      assert (guard_q <= Guard);
      assert (!win_abort_q || guard_q == Guard);
      assert (!(win_active_q || win_abort_q) || !dec_seen_q);
      if (win_active_q && !armed_q) begin
        assert (check_q >= 4'd1 && {2'b00, check_q} == since_cap_q);
        assert (dcor_idle && !dcor_dec_valid && !frac_busy && !frac_dec_valid);
      end
      if (armed_q) begin
        assert (since_cap_q > {2'b00, ArmLat});
      end

      // the double correlator runs only for the armed window, and decides once
      if (!dcor_idle) begin
        assert (!decided_q);
        assert ((armed_q && u_dcor.ctx_q == win_ctx_q) ||
                (win_abort_q && abort_ctx_q == u_dcor.ctx_q));
        assert (since_cap_q > {2'b00, ArmLat});
      end
      if (dcor_dec_valid) begin
        assert (!decided_q && dcor_idle && !frac_busy);
        assert ((armed_q && dcor_dec_ctx == win_ctx_q) || win_abort_q);
        assert (since_cap_q > {2'b00, ArmLat} + 4'd1 && !dec_seen_q);
      end
      if (win_abort_q) begin
        assert (abort_pulse_q);
      end

      // the estimator holds the one decision until its result
      if (frac_busy) begin
        assert (frac_step >= 6'd1 && frac_step < FracLast);
        assert (decided_q && dcor_idle && !frac_dec_valid);
        assert ((armed_q && frac_dec_ctx == win_ctx_q) || guard_q > frac_left);
        assert (captured_q && since_cap_q >= {2'b00, ArmLat} + 6'd1 + frac_step && !dec_seen_q);
      end
      if (frac_dec_valid) begin
        assert (decided_q && dcor_idle && !dcor_dec_valid);
      end
`endif

      // a counted decision, and one that drains under the guard after a window abort
      cover (dec_hit);
      cover (frac_dec_valid && !armed_q);
    end
  end

endmodule
