// Decision spacing against the controller's own RTL, bound into mch_ctrl: the double correlator
// and the fractional estimator run inside this module on the controller's arming and abort, and
// the controller's decision input is held to the estimator's result
module mch_formal_spacing_ctrl_props #(
    parameter integer CTX_NUM = 4,
    parameter integer CTX_W = 2,
    parameter integer GUARD_W = 8,
    parameter integer ARM_LAT = 6
) (
    input wire clk,
    input wire rst_n,
    input wire capture,
    input wire [ARM_LAT-1:0] capture_d,
    input wire win_active_q,
    input wire [CTX_W-1:0] win_slot_q,
    input wire [CTX_NUM-1:0] slot_armed,
    input wire [GUARD_W-1:0] guard_q,
    input wire ctrl_arm_valid,
    input wire [CTX_W-1:0] ctrl_arm_ctx,
    input wire [63:0] ctrl_arm_open,
    input wire ctrl_arm_late,
    input wire ctrl_abort_valid,
    input wire [CTX_W-1:0] ctrl_abort_ctx,
    input wire ctrl_dec_valid,
    input wire [CTX_W-1:0] ctrl_dec_ctx
);

  `include "mch_all.vh"
  `include "mch_acq.vh"
  `include "mch_ctrl.vh"

  localparam [GUARD_W-1:0] Guard = MCH_ABORT_GUARD;
  localparam [5:0] DecisionGap = 6'd8;
  localparam [5:0] ArmLat = ARM_LAT;
  localparam [5:0] FracLast = MCH_ACQ_FRAC_LATENCY;

  reg init_q = 1'b1;
  integer k;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // The beats, the record port, the detector's lags and the arming's lead are free.
  wire met_valid;
  wire [MCH_TIME_W-1:0] met_time;
  wire met_first;
  wire [MCH_MET_W-1:0] met_metric;
  wire [3*MCH_CPLX_W-1:0] met_lags;
  wire rec_grant;
  wire rec_valid;
  wire [MCH_CTX_REC_W-1:0] rec_data;
  wire [MCH_ARM_LEAD_W-1:0] arm_lead;

  wire dcor_dec_valid;
  wire [CTX_W-1:0] dcor_dec_ctx;
  wire dec_found;
  wire [MCH_TIME_W-1:0] dec_timing;
  wire [MCH_PEAK_W-1:0] dec_peak;
  wire [3*2*MCH_LAGACC_W-1:0] dec_lags;
  wire [MCH_FLAGS_W-1:0] dec_flags;
  wire [MCH_FCFG_W-1:0] dec_cfg;
  wire frac_dec_valid;
  wire [CTX_W-1:0] frac_dec_ctx;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rec_req;
  wire [CTX_W-1:0] rec_ctx;
  wire hold_valid;
  wire [CTX_W-1:0] hold_ctx;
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
      .dcor_arm_valid(ctrl_arm_valid),
      .dcor_arm_ctx(ctrl_arm_ctx),
      .dcor_arm_open(ctrl_arm_open),
      .dcor_arm_late(ctrl_arm_late),
      .dcor_arm_lead(arm_lead),
      .dcor_abort_valid(ctrl_abort_valid),
      .dcor_abort_ctx(ctrl_abort_ctx),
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
        if (ctrl_dec_valid) begin
          dec_seen_q <= 1'b1;
        end
      end
      if (ctrl_arm_valid) begin
        decided_q <= 1'b0;
      end else if (dcor_dec_valid) begin
        decided_q <= 1'b1;
      end
    end
  end

  // ghost: the double correlator streamed in the previous cycle
  reg streamed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streamed_q <= 1'b0;
    end else begin
      streamed_q <= (u_dcor.state_q == 4'd4);
    end
  end

  wire div_busy = u_dcor.u_div.busy_q;
  wire div_start = u_dcor.div_start_q;
  wire div_done = u_dcor.u_div.done_q;
  wire div_ready = u_dcor.div_ready_q;
  wire pass_done = u_dcor.pass_done;
  wire [GUARD_W-1:0] div_count = {{(GUARD_W - 6) {1'b0}}, u_dcor.u_div.count_q};
  wire dcor_early = (u_dcor.state_q >= 4'd1) && (u_dcor.state_q <= 4'd4);
  wire armed = win_active_q && slot_armed[win_slot_q];
  wire guard_idle = (guard_q == {GUARD_W{1'b0}});
  wire just_aborted = (guard_q == Guard);
  wire dcor_idle = (u_dcor.state_q == 4'd0);
  wire frac_busy = u_frac.busy_q;
  wire [5:0] frac_step = u_frac.step_q;
  wire [GUARD_W-1:0] frac_left = {{(GUARD_W - 6) {1'b0}}, FracLast - frac_step};

  always @(*) begin
    if (rst_n && !init_q) begin
      // the core drives the controller's decision from the estimator's result
      assume (ctrl_dec_valid == frac_dec_valid);
      assume (ctrl_dec_ctx == frac_dec_ctx);

`ifdef MCH_FORMAL_DIVIDER
      // The pass end is cut, and it rises only from a beat of the stream.
      if (pass_done) begin
        assume (streamed_q);
      end

      // an arming finds the double correlator and its divider idle
      if (ctrl_arm_valid) begin
        assert (dcor_idle && !div_busy && !div_start && !pass_done);
      end
`endif

      // the decision rules of ctx_arb.sby and ctrl_tail.sby
      if (ctrl_dec_valid) begin
        assert (captured_q && since_cap_q >= DecisionGap && !dec_seen_q);
        assert ((slot_armed != {CTX_NUM{1'b0}}) || !guard_idle);
        assert (!capture);
      end

`ifndef MCH_FORMAL_NO_LEMMAS
      // strengthening invariants: the window as the arming units see it
      if (!captured_q) begin
        assert (!win_active_q && guard_idle && since_cap_q == 6'd0);
        assert (dcor_idle && !dcor_dec_valid && !frac_busy && !frac_dec_valid);
      end
      assert (guard_q <= Guard);
      assert (guard_idle || !win_active_q);
      assert (!(win_active_q || just_aborted) || !dec_seen_q);
      if (just_aborted) begin
        assert (ctrl_abort_valid && ctrl_abort_ctx == win_slot_q);
      end
      for (k = 0; k < ARM_LAT; k = k + 1) begin
        if (capture_d[k]) begin
          assert (since_cap_q == k + 1);
        end
      end
      if (win_active_q && !armed) begin
        assert (dcor_idle && !dcor_dec_valid && !frac_busy && !frac_dec_valid);
      end
      if (armed) begin
        assert (since_cap_q > ArmLat);
      end
      if (ctrl_abort_valid && !just_aborted && armed) begin
        assert (ctrl_abort_ctx != win_slot_q);
      end

      // the double correlator runs only for the armed window, and decides once
      if (!dcor_idle) begin
        assert (!decided_q);
        assert ((armed && u_dcor.ctx_q == win_slot_q) || just_aborted);
        assert (since_cap_q > ArmLat);
      end
      if (dcor_dec_valid) begin
        assert (!decided_q && dcor_idle && !frac_busy);
        assert ((armed && dcor_dec_ctx == win_slot_q) || just_aborted);
        assert (since_cap_q > ArmLat + 6'd1 && !dec_seen_q);
      end

      // the estimator holds the one decision until its result
      if (frac_busy) begin
        assert (frac_step >= 6'd1 && frac_step < FracLast);
        assert (decided_q && dcor_idle && !frac_dec_valid);
        assert ((armed && frac_dec_ctx == win_slot_q) || guard_q > frac_left);
        assert (captured_q && since_cap_q >= ArmLat + 6'd1 + frac_step && !dec_seen_q);
      end
      if (frac_dec_valid) begin
        assert (decided_q && dcor_idle && !dcor_dec_valid);
      end
`ifdef MCH_FORMAL_DIVIDER

      // the divider runs only for the armed window's pass end, or drains under the guard
      if (dcor_early) begin
        assert (!div_busy && !div_start && !div_done);
        assert (u_dcor.state_q == 4'd1 || !div_ready);
        assert (u_dcor.state_q == 4'd4 || !pass_done);
      end
      if (!dcor_early && !dcor_idle && div_ready) begin
        assert (!div_busy && !div_start);
      end
      if (dcor_idle && guard_q < Guard - 1'b1) begin
        assert (!pass_done);
      end
      if (dcor_idle && armed) begin
        assert (!div_busy && !div_start);
      end
      assert (!div_busy || div_count <= 8'd31);
      assert (!(div_busy && div_done));
      if (!armed) begin
        assert (!div_busy || guard_q + div_count >= 8'd32);
        assert (!div_start || guard_q >= 8'd33);
        assert (!pass_done || guard_q >= 8'd34);
      end
`endif
`endif
    end
  end

endmodule
