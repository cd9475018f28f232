// Double correlator: second correlation of the coarse metric, accumulated over the K passes
// of an arrival window in a curve RAM, with the normalised lags accumulated alongside. The
// last pass tracks the peak and the right edge as it streams; a backward scan of the stored
// curve then finds the left edge, and the timing is the edge midpoint less the back-off.
// Positions the stream never delivered are masked to zero instead of being written. A window
// is found only when neither edge search was cut short of its span limit without an edge, the
// decided lag index lies in the binding region and, for K > 1, the first and last passes' own
// terms at the peak are of similar size, which pass 0 leaves as a bit length beside every curve
// entry.
module mch_dcor (
    clk,
    rst_n,
    dcor_met_valid,
    dcor_met_time,
    dcor_met_first,
    dcor_met_metric,
    dcor_met_lags,
    dcor_arm_valid,
    dcor_arm_ctx,
    dcor_arm_open,
    dcor_arm_late,
    dcor_arm_lead,
    dcor_abort_valid,
    dcor_abort_ctx,
    dcor_rec_req,
    dcor_rec_ctx,
    dcor_rec_grant,
    dcor_rec_valid,
    dcor_rec_data,
    dcor_hold_valid,
    dcor_hold_ctx,
    dcor_dec_valid,
    dcor_dec_ctx,
    dcor_dec_found,
    dcor_dec_timing,
    dcor_dec_peak,
    dcor_dec_lags,
    dcor_dec_flags,
    dcor_dec_cfg
);

  `include "mch_all.vh"
  `include "mch_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire dcor_met_valid;
  input wire [MCH_TIME_W-1:0] dcor_met_time;
  input wire dcor_met_first;
  input wire [MCH_MET_W-1:0] dcor_met_metric;
  input wire [3*MCH_CPLX_W-1:0] dcor_met_lags;
  input wire dcor_arm_valid;
  input wire [MCH_CTX_W-1:0] dcor_arm_ctx;
  input wire [MCH_TIME_W-1:0] dcor_arm_open;
  input wire dcor_arm_late;
  input wire [MCH_ARM_LEAD_W-1:0] dcor_arm_lead;
  input wire dcor_abort_valid;
  input wire [MCH_CTX_W-1:0] dcor_abort_ctx;
  output wire dcor_rec_req;
  output wire [MCH_CTX_W-1:0] dcor_rec_ctx;
  input wire dcor_rec_grant;
  input wire dcor_rec_valid;
  // The unit takes the numerology, the window, its own shadow words and the fractional
  // estimator's fields from the record.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCH_CTX_REC_W-1:0] dcor_rec_data;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire dcor_hold_valid;
  output wire [MCH_CTX_W-1:0] dcor_hold_ctx;
  output wire dcor_dec_valid;
  output wire [MCH_CTX_W-1:0] dcor_dec_ctx;
  output wire dcor_dec_found;
  output wire [MCH_TIME_W-1:0] dcor_dec_timing;
  output wire [MCH_PEAK_W-1:0] dcor_dec_peak;
  output wire [3*2*MCH_LAGACC_W-1:0] dcor_dec_lags;
  output wire [MCH_FLAGS_W-1:0] dcor_dec_flags;
  output wire [MCH_FCFG_W-1:0] dcor_dec_cfg;

  // window states
  localparam [3:0] StIdle = 4'd0;
  localparam [3:0] StArm = 4'd1;
  localparam [3:0] StSetup = 4'd2;
  localparam [3:0] StWait = 4'd3;
  localparam [3:0] StStream = 4'd4;
  localparam [3:0] StPrep = 4'd5;
  localparam [3:0] StScan = 4'd6;
  localparam [3:0] StMid = 4'd7;
  localparam [3:0] StLag = 4'd8;
  localparam [3:0] StFinish = 4'd9;

  localparam [2:0] SetupLast = 3'd6;
  localparam integer Passes = MCH_PAIRS_MAX;
  localparam integer Parts = 6;
  localparam integer IdxW = MCH_ACQ_IDX_W;
  localparam integer RelW = MCH_ACQ_REL_W;
  localparam integer DposW = MCH_ACQ_DELTA_POS_W;

  reg [3:0] state_q;
  reg [2:0] setup_count_q;

  // configuration
  reg [MCH_CTX_W-1:0] ctx_q;
  reg late_q;
  reg [MCH_TIME_W-1:0] open_q;
  reg [MCH_ARM_LEAD_W-1:0] lead_q;
  reg [MCH_CP_W-1:0] cp_q;
  reg [MCH_WIN_W-1:0] win_q;
  reg [MCH_PAIRS_W-1:0] pairs_q;
  reg [MCH_SPACING_W-1:0] spacing_q;
  reg [MCH_ACQ_FRAC_REG_W-1:0] edge_x_q;
  reg [MCH_ACQ_FRAC_REG_W-1:0] edge_y_q;
  reg [MCH_NLOG2_W-1:0] nlog2_q;
  reg signed [MCH_ACQ_BO_COEF_W-1:0] bo_size_q;
  reg signed [MCH_ACQ_BO_COEF_W-1:0] bo_cp_q;
  reg [MCH_SPAN_W-1:0] span_reg_q;
  reg [MCH_ACQ_THRESH_W-1:0] thresh_q;

  // derived geometry
  reg [MCH_SPAN_W-1:0] span_q;
  reg [IdxW-1:0] range_q;
  reg [IdxW-1:0] win_end_q;
  reg [IdxW-1:0] win_last_q;
  reg [MCH_SPAN_W-1:0] peak_margin_q;
  reg [IdxW-1:0] region_low_q;
  reg [IdxW-1:0] region_high_q;
  reg [IdxW-1:0] lag_len_q;
  reg [MCH_CP_W-1:0] early_q;
  reg signed [IdxW+1:0] lag_low_q;
  reg [MCH_ACQ_KCP_W-1:0] kcp_q;
  reg [DposW-1:0] delta_q;
  reg [DposW-1:0] pass_base_q[0:Passes-1];
  reg [MCH_ACQ_T_W-1:0] thr_det_q;
  reg [MCH_TIME_W-1:0] base_q;
  reg [RelW-1:0] end_rel_q;
  reg [MCH_TIME_W-1:0] timing_base_q;
  reg [MCH_ACQ_SIZE_W-1:0] size_q;
  reg [MCH_ACQ_SIZE_W-1:0] symbol_len_q;
  reg base_borrow_q;
  reg signed [DposW+1:0] setup_offset_q;
  reg [32:0] setup_low_q;

  // back-off of the burst, z = cN N + cCP CP rounded to samples
  reg signed [MCH_ACQ_BO_PROD_W-1:0] bo_size_s1;
  reg signed [MCH_ACQ_BO_PROD_W-1:0] bo_cp_s1;
  // Only the integer bits of the rounded sum are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [MCH_ACQ_BO_SUM_W-1:0] bo_sum_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [MCH_ACQ_BO_W-1:0] backoff_q;

  // input beat
  reg beat_valid_s1;
  reg beat_first_s1;
  reg [MCH_TIME_W-1:0] beat_time_s1;
  reg [MCH_MET_W-1:0] beat_metric_s1;
  reg [3*MCH_CPLX_W-1:0] beat_lags_s1;
  reg [3*MCH_CPLX_W-1:0] lags_delay_q[0:6];
  wire beat_take;

  // beat positions, in step with S
  wire pos_valid;
  wire pos_past;
  wire pos_inrange;
  wire pos_window;
  wire pos_last;
  wire pos_pass_zero;
  wire pos_end;
  wire pos_old_ok;
  wire pos_curve_start;
  wire pos_lag_start;
  wire pos_lag_last;
  wire [IdxW-1:0] pos_index;
  wire [IdxW-1:0] pos_index_span;
  wire [MCH_ACQ_LAG_AW:0] pos_lag_index;
  wire [MCH_ACQ_PASS_W-1:0] first_pass;
  wire [IdxW-1:0] first_index;
  wire [Passes*DposW-1:0] pass_base_flat;

  // second correlation
  wire sc_valid;
  wire [MCH_ACQ_S_W-1:0] sc_value;

  // curve and lag engines
  wire curve_req;
  wire curve_out_valid;
  wire [MCH_ACQ_ENTRY_W-1:0] curve_old;
  wire [MCH_ACQ_ENTRY_W-1:0] curve_new;
  // The scan reads T alone, the first pass's bit lengths stay unused there.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*MCH_ACQ_ENTRY_W-1:0] curve_scan_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*MCH_ACQ_T_W-1:0] curve_scan_data;
  wire curve_idle;
  wire curve_scan_valid;
  wire [MCH_ACQ_CURVE_AW-1:0] curve_scan_addr;
  reg [2:0] cv_valid_q;
  reg [2:0] cv_old_ok_q;
  reg [2:0] cv_last_q;
  reg [2:0] cv_pass_zero_q;
  reg [2:0] cv_end_q;
  reg [IdxW-1:0] cv_index_q[0:2];
  reg [IdxW-1:0] cv_index_span_q[0:2];
  reg [MCH_ACQ_S_W-1:0] cv_s_q[0:2];
  reg [MCH_ACQ_E0_W-1:0] cv_own_q[1:2];
  reg [2:0] cv_past_only_q;

  wire lag_req;
  wire [MCH_ACQ_LAG_ENTRY_W-1:0] lag_old;
  wire [MCH_ACQ_LAG_ENTRY_W-1:0] lag_new;
  wire [2*MCH_ACQ_LAG_ENTRY_W-1:0] lag_scan_data;
  reg lag_scan_valid_q;
  reg [MCH_ACQ_LAG_AW-1:0] lag_scan_addr_q;
  reg [2:0] lv_old_ok_q;
  reg [3*MCH_CPLX_W-1:0] lv_lags_q[0:2];

  // edges
  wire prep_ready;
  wire hold_valid;
  wire pass_done;
  wire have_peak;
  wire [MCH_ACQ_T_W-1:0] peak;
  wire [MCH_ACQ_E0_W-1:0] peak_own_first;
  wire [MCH_ACQ_E0_W-1:0] peak_own_last;
  wire [IdxW-1:0] right_index;
  wire right_cut;
  wire left_found;
  wire [IdxW-1:0] left_index;
  wire left_cut;

  // decision
  reg [2:0] mid_step_q;
  // Only the upper bits of the low partial product and of the edge sum are used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [IdxW:0] edge_sum_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [IdxW+1:0] decided_q;
  reg signed [IdxW+1:0] lag_pos_q;
  reg signed [IdxW+1:0] lag_rec_q;
  reg [MCH_ACQ_LAG_AW:0] lag_idx_q;
  reg clamp_q;
  reg region_ok_q;
  reg spread_ok_q;
  reg accept_q;
  reg [32:0] timing_low_q;
  reg [MCH_TIME_W-1:0] timing_q;
  reg [2:0] lag_wait_q;
  reg lag_ok_q;
  reg [3*2*MCH_LAGACC_W-1:0] dec_lags_q;
  reg found_q;
  wire dec_found;
  reg dec_valid_q;
  reg div_start_q;
  wire div_done;
  wire [MCH_PEAK_W-1:0] div_quotient;
  reg div_ready_q;

  integer stage;
  integer part;

  wire arm_hit;
  wire abort_hit;
  wire window_close;
  wire [MCH_CP_W-1:0] cp_half;
  wire [MCH_SPAN_W:0] span_default;

  assign arm_hit = dcor_arm_valid;
  assign abort_hit = dcor_abort_valid && (dcor_abort_ctx == ctx_q) && (state_q != StIdle);
  assign window_close = arm_hit || abort_hit;
  assign cp_half = {1'b0, cp_q[MCH_CP_W-1:1]};
  assign span_default = {1'b0, size_q[MCH_ACQ_SIZE_W-1:1]} + {2'b00, cp_q};

  // The record of the window is read at the arm. Each copy is dropped as soon as it arrives, and
  // it is loaded only while the window waits for it, so a window aborted before its record came
  // leaves nothing behind.
  localparam integer CfgWinLsb = MCH_FCFG_W;
  localparam integer CfgEdgeXLsb = CfgWinLsb + MCH_WIN_W;
  localparam integer CfgEdgeYLsb = CfgEdgeXLsb + MCH_ACQ_FRAC_REG_W;
  localparam integer CfgBoSizeLsb = CfgEdgeYLsb + MCH_ACQ_FRAC_REG_W;
  localparam integer CfgBoCpLsb = CfgBoSizeLsb + MCH_ACQ_BO_COEF_W;
  localparam integer CfgSpanLsb = CfgBoCpLsb + MCH_ACQ_BO_COEF_W;
  localparam integer CfgThreshLsb = CfgSpanLsb + MCH_SPAN_W;
  localparam integer CfgW = CfgThreshLsb + MCH_ACQ_THRESH_W;

  wire cfg_ready;
  wire [CfgW-1:0] cfg_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_CTX_W-1:0] cfg_ctx;
  wire cfg_full;
  wire cfg_empty;
  wire cfg_pending;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cfg_load = (state_q == StArm) && cfg_ready;
  wire [MCH_NLOG2_W-1:0] cfg_nlog2 = cfg_head[MCH_FCFG_NLOG2_LSB+:MCH_NLOG2_W];
  wire [MCH_CP_W-1:0] cfg_cp = cfg_head[MCH_FCFG_CP_LSB+:MCH_CP_W];
  wire [MCH_PAIRS_W-1:0] cfg_pairs = cfg_head[MCH_FCFG_PAIRS_LSB+:MCH_PAIRS_W];
  wire [MCH_WIN_W-1:0] cfg_win = cfg_head[CfgWinLsb+:MCH_WIN_W];
  wire [MCH_WIN_W-1:0] cfg_start = cfg_head[MCH_FCFG_START_LSB+:MCH_WIN_W];
  wire [MCH_SPACING_W-1:0] cfg_spacing = cfg_head[MCH_FCFG_SPACING_LSB+:MCH_SPACING_W];
  reg [MCH_FCFG_W-1:0] fcfg_q;

  mch_rec_client #(
      .DEPTH  (1),
      .FIELD_W(CfgW)
  ) u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .rec_take(dcor_arm_valid),
      .rec_take_ctx(dcor_arm_ctx),
      .rec_req(dcor_rec_req),
      .rec_ctx(dcor_rec_ctx),
      .rec_grant(dcor_rec_grant),
      .rec_valid(dcor_rec_valid),
      .rec_fields({
        dcor_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_THRESH+:MCH_ACQ_THRESH_W],
        dcor_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_SPAN+:MCH_SPAN_W],
        dcor_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_BACKOFF+MCH_BACKOFF_CP_LSB+:MCH_ACQ_BO_COEF_W],
        dcor_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_BACKOFF+MCH_BACKOFF_SIZE_LSB+:MCH_ACQ_BO_COEF_W],
        dcor_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_EDGE_Y+:MCH_ACQ_FRAC_REG_W],
        dcor_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_EDGE_X+:MCH_ACQ_FRAC_REG_W],
        dcor_rec_data[MCH_CTX_DESC_LSB+MCH_DESC_WIN_LSB+:MCH_WIN_W],
        dcor_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_FRAC_WEIGHTS+:MCH_FCFG_WEIGHTS_W],
        dcor_rec_data[MCH_CTX_DESC_LSB+MCH_DESC_RAMP_LSB+:MCH_RAMP_W],
        dcor_rec_data[MCH_CTX_DESC_LSB+MCH_DESC_DOPPLER_LSB+:32],
        dcor_rec_data[MCH_CTX_DESC_LSB+MCH_DESC_START_LSB+:32],
        dcor_rec_data[MCH_CTX_DESC_LSB+MCH_DESC_SPACING_LSB+:MCH_SPACING_W],
        dcor_rec_data[MCH_CTX_DESC_LSB+MCH_DESC_PAIRS_LSB+:MCH_PAIRS_W],
        dcor_rec_data[MCH_CTX_DESC_LSB+MCH_DESC_CP_LSB+:MCH_CP_W],
        dcor_rec_data[MCH_CTX_DESC_LSB+MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W]
      }),
      .rec_ready(cfg_ready),
      .rec_head(cfg_head),
      .rec_head_ctx(cfg_ctx),
      .rec_pop(cfg_ready),
      .rec_full(cfg_full),
      .rec_empty(cfg_empty),
      .rec_pending(cfg_pending)
  );

  // the fractional estimator's fields, held for the window's decision
  always @(posedge clk) begin
    if (cfg_load) begin
      fcfg_q <= cfg_head[MCH_FCFG_W-1:0];
    end
  end

  assign dcor_dec_cfg = fcfg_q;

  // window state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      setup_count_q <= 3'd0;
    end else if (arm_hit) begin
      state_q <= StArm;
      setup_count_q <= 3'd0;
    end else if (abort_hit) begin
      state_q <= StIdle;
    end else begin
      case (state_q)
        StArm: begin
          if (cfg_ready) begin
            state_q <= StSetup;
          end
        end
        StSetup: begin
          setup_count_q <= setup_count_q + 1'b1;
          if (setup_count_q == SetupLast) begin
            state_q <= StWait;
          end
        end
        StWait: begin
          if (beat_valid_s1 && beat_first_s1) begin
            state_q <= StStream;
          end
        end
        StStream: begin
          if (pass_done) begin
            state_q <= StPrep;
          end
        end
        StPrep: begin
          if (prep_ready && curve_idle) begin
            state_q <= (have_peak && (peak >= thr_det_q)) ? StScan : StFinish;
          end
        end
        StScan: begin
          if (left_found) begin
            state_q <= StMid;
          end
        end
        StMid: begin
          if (mid_step_q == 3'd3) begin
            state_q <= StLag;
          end
        end
        StLag: begin
          if (lag_ok_q) begin
            state_q <= StFinish;
          end
        end
        StFinish: begin
          if (div_ready_q) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // arming: the window's record is read at the arm and loaded when it arrives
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= {MCH_CTX_W{1'b0}};
      late_q <= 1'b0;
      open_q <= {MCH_TIME_W{1'b0}};
      lead_q <= {MCH_ARM_LEAD_W{1'b0}};
      cp_q <= MCH_CP_MIN[MCH_CP_W-1:0];
      win_q <= {{(MCH_WIN_W - 1) {1'b0}}, 1'b1};
      pairs_q <= {{(MCH_PAIRS_W - 1) {1'b0}}, 1'b1};
      spacing_q <= {MCH_SPACING_W{1'b0}};
      edge_x_q <= {MCH_ACQ_FRAC_REG_W{1'b0}};
      edge_y_q <= {MCH_ACQ_FRAC_REG_W{1'b0}};
      nlog2_q <= MCH_NLOG2_MIN[MCH_NLOG2_W-1:0];
      bo_size_q <= {MCH_ACQ_BO_COEF_W{1'b0}};
      bo_cp_q <= {MCH_ACQ_BO_COEF_W{1'b0}};
      span_reg_q <= {MCH_SPAN_W{1'b0}};
      thresh_q <= {MCH_ACQ_THRESH_W{1'b0}};
    end else if (arm_hit) begin
      ctx_q  <= dcor_arm_ctx;
      late_q <= dcor_arm_late;
      open_q <= dcor_arm_open;
      lead_q <= dcor_arm_lead;
    end else if (cfg_load) begin
      cp_q  <= cfg_cp;
      // A late window keeps only its positions up to start + W - 1. The controller arms it only
      // while one is left, so W' lies in 1 .. W and its low bits suffice.
      win_q <= late_q ? cfg_win + cfg_start - open_q[MCH_WIN_W-1:0] : cfg_win;
      if (cfg_pairs == 0) begin
        pairs_q <= 3'd1;
      end else if (cfg_pairs > 3'd5) begin
        pairs_q <= 3'd5;
      end else begin
        pairs_q <= cfg_pairs;
      end
      spacing_q <= cfg_spacing;
      edge_x_q <= cfg_head[CfgEdgeXLsb+:MCH_ACQ_FRAC_REG_W];
      edge_y_q <= cfg_head[CfgEdgeYLsb+:MCH_ACQ_FRAC_REG_W];
      nlog2_q <= cfg_nlog2;
      bo_size_q  <= cfg_head[CfgBoSizeLsb+:MCH_ACQ_BO_COEF_W];
      bo_cp_q    <= cfg_head[CfgBoCpLsb+:MCH_ACQ_BO_COEF_W];
      span_reg_q <= cfg_head[CfgSpanLsb+:MCH_SPAN_W];
      thresh_q <= cfg_head[CfgThreshLsb+:MCH_ACQ_THRESH_W];
    end
  end

  // base of the last pass
  reg [DposW-1:0] last_pass_base;
  always @(*) begin
    case (pairs_q)
      3'd2: last_pass_base = pass_base_q[1];
      3'd3: last_pass_base = pass_base_q[2];
      3'd4: last_pass_base = pass_base_q[3];
      3'd5: last_pass_base = pass_base_q[4];
      default: last_pass_base = pass_base_q[0];
    endcase
  end

  // derived geometry, over the setup cycles
  always @(posedge clk) begin
    if (cfg_load) begin
      size_q <= {{(MCH_ACQ_SIZE_W - 1) {1'b0}}, 1'b1} << cfg_nlog2;
    end
    if (state_q == StSetup) begin
      case (setup_count_q)
        3'd0: begin
          if ((span_reg_q == 0) || ({1'b0, span_reg_q} > span_default)) begin
            span_q <= span_default[MCH_SPAN_W-1:0];
          end else begin
            span_q <= span_reg_q;
          end
          kcp_q <= pairs_q * cp_half;
          symbol_len_q <= size_q + {2'b00, cp_q};
          bo_size_s1 <= {{(MCH_ACQ_BO_PROD_W - MCH_ACQ_BO_COEF_W) {bo_size_q[MCH_ACQ_BO_COEF_W-1]}}, bo_size_q}
                        <<< nlog2_q;
          bo_cp_s1 <= bo_cp_q * $signed({1'b0, cp_q});
          // early allowance a = min(CP/2, lead + G) of the binding region
          if ({2'b00, lead_q} + MCH_REACH_EARLY[MCH_ARM_LEAD_W+1:0] < {3'b000, cp_half}) begin
            early_q <= lead_q[MCH_CP_W-1:0] + MCH_REACH_EARLY[MCH_CP_W-1:0];
          end else begin
            early_q <= cp_half;
          end
        end
        3'd1: begin
          range_q <= {2'b00, win_q} + {1'b0, span_q, 1'b0} + {{(IdxW - 1) {1'b0}}, win_q[0]};
          win_end_q <= {2'b00, win_q} + {2'b00, span_q};
          win_last_q <= {2'b00, win_q} + {2'b00, span_q} - 1'b1;
          // peak allowance g = min(CP, span - 1), which keeps the peak region off index 0
          if ({1'b0, cp_q} < span_q) begin
            peak_margin_q <= {1'b0, cp_q};
          end else begin
            peak_margin_q <= span_q - 1'b1;
          end
          lag_low_q <= $signed(
              {(IdxW + 2) {1'b0}}
          ) - $signed(
              {{(IdxW + 2 - MCH_CP_W) {1'b0}}, early_q + cp_half}
          );
          thr_det_q <= thresh_q * kcp_q;
          delta_q <= spacing_q * symbol_len_q;
          bo_sum_s2 <= $signed(
              {{(MCH_ACQ_BO_SUM_W - MCH_ACQ_BO_PROD_W) {bo_size_s1[MCH_ACQ_BO_PROD_W-1]}}, bo_size_s1}
          ) + $signed(
              {{(MCH_ACQ_BO_SUM_W - MCH_ACQ_BO_PROD_W - 2) {bo_cp_s1[MCH_ACQ_BO_PROD_W-1]}}, bo_cp_s1, 2'b00}
          ) + $signed(
              MCH_ACQ_BO_HALF
          );
          {base_borrow_q, base_q[31:0]} <= {1'b0, open_q[31:0]} - {21'd0, span_q};
        end
        3'd2: begin
          region_low_q <= {2'b00, span_q - peak_margin_q};
          region_high_q <= win_last_q + {2'b00, peak_margin_q};
          lag_len_q <= {2'b00, win_q} + {2'b00, peak_margin_q};
          pass_base_q[0] <= {DposW{1'b0}};
          pass_base_q[1] <= delta_q;
          pass_base_q[2] <= {delta_q[DposW-2:0], 1'b0};
          pass_base_q[4] <= {delta_q[DposW-3:0], 2'b00};
          backoff_q <= bo_sum_s2[MCH_ACQ_BO_SUM_W-1-:MCH_ACQ_BO_W];
          base_q[MCH_TIME_W-1:32] <= open_q[MCH_TIME_W-1:32] - {31'd0, base_borrow_q};
        end
        3'd3: begin
          pass_base_q[3] <= pass_base_q[2] + delta_q;
        end
        3'd4: begin
          end_rel_q <= {1'b0, last_pass_base} + {11'd0, range_q};
          setup_offset_q <= $signed(
              {2'b00, last_pass_base}
          ) - $signed(
              {13'd0, size_q}
          ) + $signed(
              26'd1
          );
        end
        3'd5: begin
          setup_low_q <= {1'b0, base_q[31:0]} +
                         {1'b0, {(32 - DposW - 2) {setup_offset_q[DposW+1]}}, setup_offset_q};
        end
        default: begin
          timing_base_q <= {
            base_q[MCH_TIME_W-1:32] + {32{setup_offset_q[DposW+1]}} + {31'd0, setup_low_q[32]},
            setup_low_q[31:0]
          };
        end
      endcase
    end
  end

  // input beats
  assign beat_take = beat_valid_s1 && ((state_q == StStream) ||
                                      ((state_q == StWait) && beat_first_s1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
      beat_first_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= dcor_met_valid;
      beat_first_s1 <= dcor_met_first;
    end
  end

  always @(posedge clk) begin
    beat_time_s1   <= dcor_met_time;
    beat_metric_s1 <= dcor_met_metric;
    beat_lags_s1   <= dcor_met_lags;
  end

  mch_dcor_scorr u_scorr (
      .clk(clk),
      .rst_n(rst_n),
      .sc_restart(state_q == StArm),
      .sc_cp_half(cp_half),
      .sc_in_valid(beat_take),
      .sc_in_first(beat_first_s1 && (state_q == StWait)),
      .sc_in_metric(beat_metric_s1),
      .sc_out_valid(sc_valid),
      .sc_out_value(sc_value)
  );

  // beat positions
  genvar gb;
  generate
    for (gb = 0; gb < Passes; gb = gb + 1) begin : g_base
      assign pass_base_flat[gb*DposW+:DposW] = pass_base_q[gb];
    end
  endgenerate

  mch_dcor_pos u_pos (
      .clk(clk),
      .rst_n(rst_n),
      .pos_flush(state_q == StArm),
      .pos_in_valid(beat_take),
      .pos_in_time(beat_time_s1),
      .pos_base(base_q),
      .pos_end_rel(end_rel_q),
      .pos_pass_base(pass_base_flat),
      .pos_pairs(pairs_q),
      .pos_range(range_q),
      .pos_span(span_q),
      .pos_win_end(win_end_q),
      .pos_win_last(win_last_q),
      .pos_lag_low(region_low_q),
      .pos_out_valid(pos_valid),
      .pos_out_past(pos_past),
      .pos_out_inrange(pos_inrange),
      .pos_out_record(pos_window),
      .pos_out_last(pos_last),
      .pos_out_pass_zero(pos_pass_zero),
      .pos_out_end(pos_end),
      .pos_out_old_ok(pos_old_ok),
      .pos_out_curve_start(pos_curve_start),
      .pos_out_lag_start(pos_lag_start),
      .pos_out_lag_last(pos_lag_last),
      .pos_out_index(pos_index),
      .pos_out_index_span(pos_index_span),
      .pos_out_lag_index(pos_lag_index),
      .pos_first_pass(first_pass),
      .pos_first_index(first_index)
  );

  always @(posedge clk) begin
    lags_delay_q[0] <= beat_lags_s1;
    for (stage = 1; stage < 7; stage = stage + 1) begin
      lags_delay_q[stage] <= lags_delay_q[stage-1];
    end
  end

  // curve accumulation
  assign curve_req = pos_valid && pos_inrange && sc_valid && (state_q == StStream);

  mch_acq_pairram #(
      .ENTRY_W(MCH_ACQ_ENTRY_W),
      .LANES(1),
      .DEPTH(MCH_ACQ_CURVE_WORDS),
      .AW(MCH_ACQ_CURVE_AW)
  ) u_curve (
      .clk(clk),
      .rst_n(rst_n),
      .pr_restart(state_q == StArm),
      .pr_req_valid(curve_req),
      .pr_req_addr(pos_index[MCH_ACQ_CURVE_AW:1]),
      .pr_req_odd(pos_index[0]),
      .pr_req_start(pos_curve_start),
      // every pass ends on the odd index L - 1
      .pr_req_last(1'b0),
      .pr_out_valid(curve_out_valid),
      .pr_out_old(curve_old),
      .pr_new(curve_new),
      .pr_scan_valid(curve_scan_valid),
      .pr_scan_addr(curve_scan_addr),
      .pr_scan_data(curve_scan_word),
      .pr_idle(curve_idle)
  );

  assign curve_scan_data = {
    curve_scan_word[MCH_ACQ_ENTRY_W+:MCH_ACQ_T_W], curve_scan_word[0+:MCH_ACQ_T_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv_valid_q <= 3'b000;
      cv_past_only_q <= 3'b000;
    end else if (state_q == StArm) begin
      cv_valid_q <= 3'b000;
      cv_past_only_q <= 3'b000;
    end else begin
      cv_valid_q <= {cv_valid_q[1:0], curve_req};
      cv_past_only_q <= {cv_past_only_q[1:0], pos_valid && pos_past && (state_q == StStream)};
    end
  end

  always @(posedge clk) begin
    cv_old_ok_q <= {cv_old_ok_q[1:0], pos_old_ok};
    cv_last_q <= {cv_last_q[1:0], pos_last};
    cv_pass_zero_q <= {cv_pass_zero_q[1:0], pos_pass_zero};
    cv_end_q <= {cv_end_q[1:0], pos_end};
    cv_index_q[0] <= pos_index;
    cv_index_span_q[0] <= pos_index_span;
    cv_s_q[0] <= sc_value;
    for (stage = 1; stage < 3; stage = stage + 1) begin
      cv_index_q[stage] <= cv_index_q[stage-1];
      cv_index_span_q[stage] <= cv_index_span_q[stage-1];
      cv_s_q[stage] <= cv_s_q[stage-1];
    end
    cv_own_q[1] <= bit_length(cv_s_q[0]);
    cv_own_q[2] <= cv_own_q[1];
  end

  // Pass 0 stores the bit length of its own term beside T, and later passes carry it. A masked
  // entry carries zero, as pass 0 never delivered it.
  assign curve_new = {
    cv_pass_zero_q[2] ? cv_own_q[2] :
        (cv_old_ok_q[2] ? curve_old[MCH_ACQ_T_W+:MCH_ACQ_E0_W] : {MCH_ACQ_E0_W{1'b0}}),
    (cv_old_ok_q[2] ? curve_old[MCH_ACQ_T_W-1:0] : {MCH_ACQ_T_W{1'b0}}) +
        {{(MCH_ACQ_T_W - MCH_ACQ_S_W) {1'b0}}, cv_s_q[2]}
  };

  function [MCH_ACQ_E0_W-1:0] bit_length;
    input [MCH_ACQ_S_W-1:0] value;
    integer position;
    begin
      bit_length = {MCH_ACQ_E0_W{1'b0}};
      for (position = 0; position < MCH_ACQ_S_W; position = position + 1) begin
        if (value[position]) begin
          bit_length = position[MCH_ACQ_E0_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // lag accumulation over the record, from the peak region's low end to the window's end
  assign lag_req = curve_req && pos_window;

  mch_acq_pairram #(
      .ENTRY_W(MCH_ACQ_LAG_ENTRY_W),
      .LANES(1),
      .DEPTH(MCH_ACQ_LAG_WORDS),
      .AW(MCH_ACQ_LAG_AW)
  ) u_lags (
      .clk(clk),
      .rst_n(rst_n),
      .pr_restart(state_q == StArm),
      .pr_req_valid(lag_req),
      .pr_req_addr(pos_lag_index[MCH_ACQ_LAG_AW:1]),
      .pr_req_odd(pos_lag_index[0]),
      .pr_req_start(pos_lag_start),
      .pr_req_last(pos_lag_last),
      .pr_out_old(lag_old),
      .pr_new(lag_new),
      .pr_scan_valid(lag_scan_valid_q),
      .pr_scan_addr(lag_scan_addr_q),
      .pr_scan_data(lag_scan_data),
      // The lag RAM runs in step with the curve RAM, whose valid and idle flags serve both.
      /* verilator lint_off PINCONNECTEMPTY */
      .pr_out_valid(),
      .pr_idle()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always @(posedge clk) begin
    lv_old_ok_q  <= {lv_old_ok_q[1:0], pos_old_ok};
    lv_lags_q[0] <= lags_delay_q[6];
    lv_lags_q[1] <= lv_lags_q[0];
    lv_lags_q[2] <= lv_lags_q[1];
  end

  genvar gp;
  generate
    for (gp = 0; gp < Parts; gp = gp + 1) begin : g_lag_new
      assign lag_new[gp*MCH_ACQ_LAGSUM_W+:MCH_ACQ_LAGSUM_W] =
          (lv_old_ok_q[2] ? lag_old[gp*MCH_ACQ_LAGSUM_W+:MCH_ACQ_LAGSUM_W] :
           {MCH_ACQ_LAGSUM_W{1'b0}}) +
          {{(MCH_ACQ_LAGSUM_W - MCH_ACQ_LAG_PART_W) {lv_lags_q[2][gp*MCH_ACQ_LAG_PART_W+MCH_ACQ_LAG_PART_W-1]}},
           lv_lags_q[2][gp*MCH_ACQ_LAG_PART_W+:MCH_ACQ_LAG_PART_W]};
    end
  endgenerate

  mch_dcor_edge u_edge (
      .clk(clk),
      .rst_n(rst_n),
      .edge_flush(state_q == StArm),
      .edge_stream(state_q == StStream),
      .edge_prep(state_q == StPrep),
      .edge_scan((state_q == StScan) && !window_close),
      .edge_in_curve(curve_out_valid && cv_valid_q[2]),
      .edge_in_past(cv_past_only_q[2]),
      .edge_in_last(cv_last_q[2]),
      .edge_in_end(cv_end_q[2]),
      .edge_in_index(cv_index_q[2]),
      .edge_in_index_span(cv_index_span_q[2]),
      .edge_in_value(curve_new[MCH_ACQ_T_W-1:0]),
      .edge_in_own_first(curve_new[MCH_ACQ_T_W+:MCH_ACQ_E0_W]),
      .edge_in_own_last(cv_own_q[2]),
      .edge_x(edge_x_q),
      .edge_y(edge_y_q),
      .edge_thr_det(thr_det_q),
      .edge_span(span_q),
      .edge_pairs(pairs_q),
      .edge_first_pass(first_pass),
      .edge_first_index(first_index),
      .edge_region_low(region_low_q),
      .edge_region_high(region_high_q),
      .edge_scan_data(curve_scan_data),
      .edge_scan_valid(curve_scan_valid),
      .edge_scan_addr(curve_scan_addr),
      .edge_prep_ready(prep_ready),
      .edge_hold(hold_valid),
      .edge_pass_done(pass_done),
      .edge_have_peak(have_peak),
      .edge_peak(peak),
      .edge_own_first(peak_own_first),
      .edge_own_last(peak_own_last),
      .edge_right(right_index),
      .edge_right_cut(right_cut),
      .edge_left_found(left_found),
      .edge_left(left_index),
      .edge_left_cut(left_cut)
  );

  // bit lengths of the first and last passes' own terms at the peak
  localparam [MCH_ACQ_E0_W:0] PassSpread = MCH_PASS_SPREAD[MCH_ACQ_E0_W:0];
  wire [MCH_ACQ_E0_W:0] own_first_wide = {1'b0, peak_own_first};
  wire [MCH_ACQ_E0_W:0] own_last_wide = {1'b0, peak_own_last};

  // midpoint, back-off, lag position, binding checks and timing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_step_q <= 3'd0;
    end else if (state_q == StMid) begin
      mid_step_q <= mid_step_q + 1'b1;
    end else begin
      mid_step_q <= 3'd0;
    end
  end

  always @(posedge clk) begin
    edge_sum_q <= {1'b0, left_index} + {1'b0, right_index};
    decided_q <= $signed(
        {2'b00, edge_sum_q[IdxW:1]}
    ) - $signed(
        {{(IdxW + 2 - MCH_ACQ_BO_W) {backoff_q[MCH_ACQ_BO_W-1]}}, backoff_q}
    );
    lag_pos_q <= decided_q - $signed({4'b0000, span_q});
    lag_rec_q <= decided_q - $signed({2'b00, region_low_q});
    // The record entry is j + g. One past the record refuses the window, and its read stays on
    // the last entry.
    if (lag_rec_q < 0) begin
      lag_idx_q <= {(MCH_ACQ_LAG_AW + 1) {1'b0}};
    end else if (lag_rec_q >= $signed({2'b00, lag_len_q})) begin
      lag_idx_q <= lag_len_q[MCH_ACQ_LAG_AW:0] - 1'b1;
    end else begin
      lag_idx_q <= lag_rec_q[MCH_ACQ_LAG_AW:0];
    end
    clamp_q <= lag_rec_q < 0;
    region_ok_q <= (lag_pos_q >= lag_low_q) && (lag_pos_q < $signed({4'b0000, win_q}));
    spread_ok_q <= (pairs_q == 3'd1) || ((own_first_wide <= own_last_wide + PassSpread) &&
                                         (own_last_wide <= own_first_wide + PassSpread));
    accept_q <= region_ok_q && spread_ok_q && !left_cut && !right_cut;
    // The carry out of the low word is bit 32 alone, so the offset's sign must not reach it.
    timing_low_q <= {1'b0, timing_base_q[31:0]} +
                    {1'b0, {(32 - IdxW - 2) {decided_q[IdxW+1]}}, decided_q};
    timing_q <= {
      timing_base_q[MCH_TIME_W-1:32] + {32{decided_q[IdxW+1]}} + {31'd0, timing_low_q[32]},
      timing_low_q[31:0]
    };
  end

  // lag read at the clamped position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_scan_valid_q <= 1'b0;
      lag_scan_addr_q <= {MCH_ACQ_LAG_AW{1'b0}};
      lag_wait_q <= 3'd0;
      lag_ok_q <= 1'b0;
    end else begin
      lag_scan_valid_q <= 1'b0;
      lag_ok_q <= 1'b0;
      if (state_q == StLag) begin
        lag_wait_q <= lag_wait_q + 1'b1;
        if ((lag_wait_q == 3'd0) && !window_close) begin
          lag_scan_valid_q <= 1'b1;
          lag_scan_addr_q  <= lag_idx_q[MCH_ACQ_LAG_AW:1];
        end
        if (lag_wait_q == 3'd3) begin
          lag_ok_q <= 1'b1;
        end
      end else begin
        lag_wait_q <= 3'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (state_q == StLag && lag_wait_q == 3'd3) begin
      for (part = 0; part < Parts; part = part + 1) begin
        dec_lags_q[part*MCH_LAGACC_W+:MCH_LAGACC_W] <= lag_written(lag_idx_q) ? sext_lag(lag_idx_q[0] ?
                     lag_scan_data[MCH_ACQ_LAG_ENTRY_W+part*MCH_ACQ_LAGSUM_W+:MCH_ACQ_LAGSUM_W] :
                     lag_scan_data[part*MCH_ACQ_LAGSUM_W+:MCH_ACQ_LAGSUM_W]) : {MCH_LAGACC_W{1'b0}};
      end
    end else if (state_q == StPrep) begin
      dec_lags_q <= {(3 * 2 * MCH_LAGACC_W) {1'b0}};
    end
  end

  function lag_written;
    input [MCH_ACQ_LAG_AW:0] index;
    begin
      lag_written = (first_pass != pairs_q - 1'b1) ||
                    ({2'b00, index} + region_low_q >= first_index);
    end
  endfunction

  function [MCH_LAGACC_W-1:0] sext_lag;
    input [MCH_ACQ_LAGSUM_W-1:0] value;
    begin
      sext_lag = {{(MCH_LAGACC_W - MCH_ACQ_LAGSUM_W) {value[MCH_ACQ_LAGSUM_W-1]}}, value};
    end
  endfunction

  // Peak report. Only a pass end of the open window starts a divide, and the arming state
  // stops any divide still running, so an old window's done pulse never marks a new one ready.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_start_q <= 1'b0;
      div_ready_q <= 1'b0;
    end else begin
      div_start_q <= pass_done && (state_q == StStream) && !arm_hit && !abort_hit;
      if (state_q == StArm) begin
        div_ready_q <= 1'b0;
      end else if (div_done) begin
        div_ready_q <= 1'b1;
      end else if (dec_valid_q) begin
        div_ready_q <= 1'b0;
      end
    end
  end

  mch_dcor_div u_div (
      .clk(clk),
      .rst_n(rst_n),
      .div_flush(state_q == StArm),
      .div_start(div_start_q),
      .div_dividend(have_peak ? peak : {MCH_ACQ_T_W{1'b0}}),
      .div_divisor({kcp_q[MCH_ACQ_DIV_W-5:0], 4'b0000}),
      .div_done(div_done),
      .div_quotient(div_quotient)
  );

  // decision
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
      found_q <= 1'b0;
    end else begin
      dec_valid_q <= (state_q == StFinish) && div_ready_q && !arm_hit && !abort_hit;
      if (state_q == StPrep) begin
        found_q <= have_peak && (peak >= thr_det_q);
      end
    end
  end

  // A peak at or above the threshold is refused when an edge search was cut, the burst lies
  // outside the binding region or one of the passes saw no pair of it. The checks settle in the
  // midpoint steps, long before the decision.
  assign dec_found = found_q && accept_q;

  assign dcor_hold_valid = hold_valid;
  assign dcor_hold_ctx = ctx_q;
  assign dcor_dec_valid = dec_valid_q;
  assign dcor_dec_ctx = ctx_q;
  assign dcor_dec_found = dec_found;
  assign dcor_dec_timing = dec_found ? timing_q : {MCH_TIME_W{1'b0}};
  assign dcor_dec_peak = div_quotient;
  assign dcor_dec_lags = dec_found ? dec_lags_q : {(3 * 2 * MCH_LAGACC_W) {1'b0}};
  assign dcor_dec_flags = {
    {(MCH_FLAGS_W - MCH_FLAG_WINDOW_CLAMP - 1) {1'b0}},
    dec_found & clamp_q,
    {(MCH_FLAG_WINDOW_CLAMP - MCH_FLAG_LATE_OPEN - 1) {1'b0}},
    late_q
  };

endmodule
