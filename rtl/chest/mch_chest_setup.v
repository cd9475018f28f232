// Per-burst constants of the channel estimator, computed one step at a time while
// the full-band preamble is stored: the noise scale of the taps, the pilot
// reciprocal, the lattice phase of each quarter start and the pilot pattern.
// The short-preamble rotation needs g and the ramp-rotated smoother taps need
// the measured slope angle, so each is computed on its own kick.
module mch_chest_setup (
    clk,
    rst_n,
    setup_start,
    setup_nlog2,
    setup_short_ok,
    setup_cp,
    setup_df,
    setup_boost,
    setup_c1,
    setup_c2,
    setup_c3,
    setup_tset,
    setup_pat_set,
    setup_pat_addr,
    setup_pat_data,
    setup_g_start,
    setup_g,
    setup_t_start,
    setup_angle,
    setup_done,
    setup_k_done,
    setup_t_done,
    setup_vq,
    setup_c0,
    setup_a1,
    setup_a2,
    setup_a3,
    setup_b1,
    setup_b2,
    setup_b3,
    setup_kr,
    setup_ki,
    setup_rho,
    setup_lat_mod,
    setup_lat_div,
    setup_pattern
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  input wire clk;
  input wire rst_n;
  input wire setup_start;
  input wire [MCH_NLOG2_W-1:0] setup_nlog2;
  input wire setup_short_ok;
  input wire [MCH_CP_W-1:0] setup_cp;
  input wire [MCH_CHEST_DF_W-1:0] setup_df;
  input wire [MCH_CHEST_RHO_W-1:0] setup_boost;
  input signed [MCH_CHEST_TAP_W-1:0] setup_c1;
  input signed [MCH_CHEST_TAP_W-1:0] setup_c2;
  input signed [MCH_CHEST_TAP_W-1:0] setup_c3;
  input wire setup_tset;
  output wire setup_pat_set;
  output wire [MCH_TBL_PAT_AW-1:0] setup_pat_addr;
  input wire [MCH_PAT_W-1:0] setup_pat_data;
  input wire setup_g_start;
  input wire [MCH_G_W-1:0] setup_g;
  input wire setup_t_start;
  input wire [MCH_CHEST_ANGLE_W-1:0] setup_angle;
  output wire setup_done;
  output wire setup_k_done;
  output reg setup_t_done;
  output reg [MCH_CHEST_VQ_W-1:0] setup_vq;
  output reg signed [MCH_CHEST_W0_W-1:0] setup_c0;
  output reg signed [MCH_CHEST_RTAP_W-1:0] setup_a1;
  output reg signed [MCH_CHEST_RTAP_W-1:0] setup_a2;
  output reg signed [MCH_CHEST_RTAP_W-1:0] setup_a3;
  output reg signed [MCH_CHEST_RTAP_W-1:0] setup_b1;
  output reg signed [MCH_CHEST_RTAP_W-1:0] setup_b2;
  output reg signed [MCH_CHEST_RTAP_W-1:0] setup_b3;
  output reg signed [MCH_CHEST_K_W-1:0] setup_kr;
  output reg signed [MCH_CHEST_K_W-1:0] setup_ki;
  output reg [MCH_CHEST_RHO_W-1:0] setup_rho;
  output wire [3*MCH_CHEST_DF_W-1:0] setup_lat_mod;
  output wire [3*MCH_CHEST_IDX_W-1:0] setup_lat_div;
  output wire [MCH_CHEST_PAT_NUM*MCH_PAT_W-1:0] setup_pattern;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_TAPS = 3'd1;
  localparam [2:0] ST_DIV = 3'd2;
  localparam [2:0] ST_PAT = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  localparam integer DIV_X_W = 29;
  localparam integer DIV_D_W = 32;
  localparam [4:0] DIV_LAST = 5'd15;
  localparam [MCH_CHEST_RHO_W-1:0] RHO_MAX = 16'hFFFF;
  localparam [MCH_CHEST_RHO_W-1:0] BOOST_SAT = 16'd4096;
  localparam [MCH_BIN_W:0] QUARTER_MAX = 13'd1024;

  integer e;

  reg [2:0] state_q;
  reg [4:0] step_q;
  reg [1:0] div_job_q;
  reg [4:0] pat_q;

  // trig and product pipeline
  reg [11:0] trig_angle;
  wire signed [MCH_CHEST_TRIG_W-1:0] trig_cos;
  wire signed [MCH_CHEST_TRIG_W-1:0] trig_sin;

  mch_chest_trig u_trig (
      .clk(clk),
      .trig_angle(trig_angle),
      .trig_cos(trig_cos),
      .trig_sin(trig_sin)
  );

  // tap angles ((i A + 8) >> 4) mod 4096 from the measured slope angle A
  wire [3:0] up_shift = MCH_CHEST_NLOG2_TOP - setup_nlog2;
  reg [1:0] t_step_q;
  reg t_run_q;
  wire signed [MCH_CHEST_ANGLE_W+1:0] angle_x1 = {
    {2{setup_angle[MCH_CHEST_ANGLE_W-1]}}, setup_angle
  };
  wire signed [MCH_CHEST_ANGLE_W+1:0] angle_x2 = {
    setup_angle[MCH_CHEST_ANGLE_W-1], setup_angle, 1'b0
  };
  wire signed [MCH_CHEST_ANGLE_W+1:0] tap_mult = (t_step_q == 2'd0) ? angle_x1 :
      (t_step_q == 2'd1) ? angle_x2 : (angle_x1 + angle_x2);
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MCH_CHEST_ANGLE_W+1:0] tap_rounded = tap_mult + 18'sd8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [11:0] tap_angle = tap_rounded[15:4];

  // rotation angle (g CP 2^(14-n)) mod 4096
  wire [3:0] k_shift = MCH_CHEST_ROT_LOG2 - setup_nlog2;
  wire [11:0] g_cp = {{(12 - MCH_G_W) {setup_g[MCH_G_W-1]}}, setup_g} * {1'b0, setup_cp};
  wire [11:0] k_angle = g_cp << k_shift;

  reg [2:0] tap_sel_q[0:2];
  reg [2:0] k_q;
  reg signed [MCH_CHEST_TAP_W-1:0] tap_coef_q[0:1];
  reg signed [MCH_CHEST_TAP_W+MCH_CHEST_TRIG_W-1:0] prod_c_q;
  reg signed [MCH_CHEST_TAP_W+MCH_CHEST_TRIG_W-1:0] prod_s_q;
  reg signed [MCH_CHEST_TRIG_W+15:0] prod_kc_q;
  reg signed [MCH_CHEST_TRIG_W+15:0] prod_ks_q;
  reg k_done_q;

  wire tap_issue = t_run_q;
  wire k_issue = setup_g_start;

  always @(*) begin
    trig_angle = tap_angle;
    if (k_issue) begin
      trig_angle = k_angle;
    end
  end

  // rounded products
  localparam signed [MCH_CHEST_TAP_W+MCH_CHEST_TRIG_W-1:0] RND_TAP = 30'sd32768;
  localparam signed [MCH_CHEST_TRIG_W+15:0] RND_K = 34'sd32768;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MCH_CHEST_TAP_W+MCH_CHEST_TRIG_W-1:0] tap_c_rnd = prod_c_q + RND_TAP;
  wire signed [MCH_CHEST_TAP_W+MCH_CHEST_TRIG_W-1:0] tap_s_rnd = prod_s_q + RND_TAP;
  wire signed [MCH_CHEST_TRIG_W+15:0] k_c_rnd = prod_kc_q + RND_K;
  wire signed [MCH_CHEST_TRIG_W+15:0] k_s_rnd = prod_ks_q + RND_K;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_sel_q[0] <= 3'd0;
      tap_sel_q[1] <= 3'd0;
      tap_sel_q[2] <= 3'd0;
      t_step_q <= 2'd0;
      t_run_q <= 1'b0;
      setup_t_done <= 1'b0;
      k_q <= 3'd0;
      k_done_q <= 1'b0;
      setup_a1 <= {MCH_CHEST_RTAP_W{1'b0}};
      setup_a2 <= {MCH_CHEST_RTAP_W{1'b0}};
      setup_a3 <= {MCH_CHEST_RTAP_W{1'b0}};
      setup_b1 <= {MCH_CHEST_RTAP_W{1'b0}};
      setup_b2 <= {MCH_CHEST_RTAP_W{1'b0}};
      setup_b3 <= {MCH_CHEST_RTAP_W{1'b0}};
      setup_kr <= {MCH_CHEST_K_W{1'b0}};
      setup_ki <= {MCH_CHEST_K_W{1'b0}};
    end else begin
      tap_sel_q[0] <= 3'd0;
      if (tap_issue & ~k_issue) begin
        tap_sel_q[0] <= 3'd1 << t_step_q;
      end
      tap_sel_q[1] <= tap_sel_q[0];
      tap_sel_q[2] <= tap_sel_q[1];
      setup_t_done <= tap_sel_q[2][2];
      if (setup_t_start) begin
        t_run_q  <= 1'b1;
        t_step_q <= 2'd0;
      end else if (t_run_q & ~k_issue) begin
        t_step_q <= t_step_q + 2'd1;
        if (t_step_q == 2'd2) begin
          t_run_q <= 1'b0;
        end
      end
      k_q <= {k_q[1:0], k_issue};
      if (setup_g_start) begin
        k_done_q <= 1'b0;
      end else if (k_q[2]) begin
        k_done_q <= 1'b1;
      end
      if (tap_sel_q[2][0]) begin
        setup_a1 <= tap_c_rnd[16+:MCH_CHEST_RTAP_W];
        setup_b1 <= tap_s_rnd[16+:MCH_CHEST_RTAP_W];
      end
      if (tap_sel_q[2][1]) begin
        setup_a2 <= tap_c_rnd[16+:MCH_CHEST_RTAP_W];
        setup_b2 <= tap_s_rnd[16+:MCH_CHEST_RTAP_W];
      end
      if (tap_sel_q[2][2]) begin
        setup_a3 <= tap_c_rnd[16+:MCH_CHEST_RTAP_W];
        setup_b3 <= tap_s_rnd[16+:MCH_CHEST_RTAP_W];
      end
      if (k_q[2]) begin
        setup_kr <= k_c_rnd[16+:MCH_CHEST_K_W];
        setup_ki <= k_s_rnd[16+:MCH_CHEST_K_W];
      end
    end
  end

  always @(posedge clk) begin
    tap_coef_q[0] <= (t_step_q == 2'd0) ? setup_c1 : (t_step_q == 2'd1) ? setup_c2 : setup_c3;
    tap_coef_q[1] <= tap_coef_q[0];
    prod_c_q <= tap_coef_q[1] * trig_cos;
    prod_s_q <= tap_coef_q[1] * trig_sin;
    prod_kc_q <= trig_cos * MCH_CHEST_INV_SQRT2;
    prod_ks_q <= trig_sin * MCH_CHEST_INV_SQRT2;
  end

  assign setup_k_done = k_done_q;

  // centre tap
  wire signed [MCH_CHEST_W0_W-1:0] c_sum = {{(MCH_CHEST_W0_W - MCH_CHEST_TAP_W) {setup_c1[MCH_CHEST_TAP_W-1]}}, setup_c1} +
      {{(MCH_CHEST_W0_W - MCH_CHEST_TAP_W) {setup_c2[MCH_CHEST_TAP_W-1]}}, setup_c2} +
      {{(MCH_CHEST_W0_W - MCH_CHEST_TAP_W) {setup_c3[MCH_CHEST_TAP_W-1]}}, setup_c3};

  // noise scale Q = 4 S^2 + 2 (c1^2 + c2^2 + c3^2), one square a step
  wire signed [MCH_CHEST_TSUM_W-1:0] tap_sum = c_sum[MCH_CHEST_TSUM_W-1:0];
  wire signed [MCH_CHEST_TSUM_W-1:0] tap_c1x = {
    {(MCH_CHEST_TSUM_W - MCH_CHEST_TAP_W) {setup_c1[MCH_CHEST_TAP_W-1]}}, setup_c1
  };
  wire signed [MCH_CHEST_TSUM_W-1:0] tap_c2x = {
    {(MCH_CHEST_TSUM_W - MCH_CHEST_TAP_W) {setup_c2[MCH_CHEST_TAP_W-1]}}, setup_c2
  };
  wire signed [MCH_CHEST_TSUM_W-1:0] tap_c3x = {
    {(MCH_CHEST_TSUM_W - MCH_CHEST_TAP_W) {setup_c3[MCH_CHEST_TAP_W-1]}}, setup_c3
  };
  reg signed [MCH_CHEST_TSUM_W-1:0] sq_op_q;
  reg [2*MCH_CHEST_TSUM_W-1:0] sq_q;
  reg [1:0] sq_sel_q;
  reg sq_four_q;
  reg [1:0] sq_vld_q;
  reg [MCH_CHEST_Q_W-1:0] q_acc_q;
  wire [MCH_CHEST_QS_W-1:0] q_scaled = q_acc_q[MCH_CHEST_Q_W-1:8];
  wire [MCH_CHEST_VQ_W-1:0] qs_ext = {{(MCH_CHEST_VQ_W - MCH_CHEST_QS_W) {1'b0}}, q_scaled};
  // 53 Qs = 32 Qs + 16 Qs + 4 Qs + Qs
  wire [MCH_CHEST_VQ_W-1:0] vq_combined = (qs_ext << 5) + (qs_ext << 4) + (qs_ext << 2) + qs_ext;
  wire [MCH_CHEST_VQ_W-1:0] vq_dropped = qs_ext << 6;

  always @(posedge clk) begin
    sq_q <= sq_op_q * sq_op_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_op_q   <= {MCH_CHEST_TSUM_W{1'b0}};
      sq_sel_q  <= 2'd0;
      sq_four_q <= 1'b0;
      sq_vld_q  <= 2'd0;
      q_acc_q   <= {MCH_CHEST_Q_W{1'b0}};
      setup_vq  <= {MCH_CHEST_VQ_W{1'b0}};
    end else begin
      sq_vld_q  <= {sq_vld_q[0], 1'b0};
      sq_four_q <= (sq_sel_q == 2'd0);
      if ((state_q == ST_TAPS) && (step_q < 5'd4)) begin
        sq_op_q <= (step_q == 5'd0) ? tap_sum : (step_q == 5'd1) ? tap_c1x : (step_q == 5'd2) ? tap_c2x : tap_c3x;
        sq_sel_q <= step_q[1:0];
        sq_vld_q[0] <= 1'b1;
      end
      if (setup_start) begin
        q_acc_q <= {MCH_CHEST_Q_W{1'b0}};
      end else if (sq_vld_q[1]) begin
        q_acc_q <= q_acc_q + (sq_four_q ? {sq_q[MCH_CHEST_Q_W-3:0], 2'b00} : {sq_q[MCH_CHEST_Q_W-2:0], 1'b0});
      end
      if ((state_q == ST_TAPS) && (step_q == 5'd7)) begin
        setup_vq <= setup_short_ok ? vq_combined : vq_dropped;
      end
    end
  end

  // restoring divider shared by the pilot reciprocal and the lattice phases
  reg [DIV_X_W-1:0] div_rem_q;
  reg [MCH_CHEST_RHO_W-2:0] div_quo_q;
  reg [MCH_CHEST_DF_W-1:0] lat_mod_q[1:3];
  reg [MCH_CHEST_IDX_W-1:0] lat_div_q[1:3];
  wire [DIV_D_W-1:0] div_den = (div_job_q == 2'd0) ? {16'd0, setup_boost} : {26'd0, setup_df};
  wire [DIV_D_W-1:0] div_shifted = div_den << (DIV_LAST - step_q);
  wire div_fits = ({3'b000, div_rem_q} >= div_shifted);
  wire [DIV_X_W-1:0] div_rem_d = div_fits ? (div_rem_q - div_shifted[DIV_X_W-1:0]) : div_rem_q;
  wire [MCH_CHEST_RHO_W-1:0] div_quo_d = {div_quo_q, div_fits};
  wire [MCH_BIN_W:0] quarter_start = QUARTER_MAX >> up_shift;

  // pattern entries
  reg [MCH_PAT_W-1:0] pattern_q[0:MCH_CHEST_PAT_NUM-1];
  reg [1:0] pat_vld_q;
  reg [3:0] pat_idx_q[0:1];

  // entry mod Df: entries are below 32 and Df at least 8, so three steps suffice
  wire [MCH_CHEST_DF_W+1:0] df_x1 = {2'b00, setup_df};
  wire [MCH_CHEST_DF_W+1:0] df_x2 = {1'b0, setup_df, 1'b0};
  wire [MCH_CHEST_DF_W+1:0] df_x3 = df_x1 + df_x2;
  wire [MCH_CHEST_DF_W+1:0] entry_x = {3'b000, setup_pat_data};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_CHEST_DF_W+1:0] entry_mod = (entry_x >= df_x3) ? (entry_x - df_x3) :
      (entry_x >= df_x2) ? (entry_x - df_x2) : (entry_x >= df_x1) ? (entry_x - df_x1) : entry_x;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MCH_PAT_W-1:0] pat_reduced = entry_mod[MCH_PAT_W-1:0];

  assign setup_pat_set  = setup_tset;
  assign setup_pat_addr = pat_q[3:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      step_q <= 5'd0;
      div_job_q <= 2'd0;
      pat_q <= 5'd0;
      div_rem_q <= {DIV_X_W{1'b0}};
      div_quo_q <= {(MCH_CHEST_RHO_W - 1) {1'b0}};
      setup_rho <= {MCH_CHEST_RHO_W{1'b0}};
      setup_c0 <= {MCH_CHEST_W0_W{1'b0}};
      pat_vld_q <= 2'b00;
      pat_idx_q[0] <= 4'd0;
      pat_idx_q[1] <= 4'd0;
      for (e = 1; e <= 3; e = e + 1) begin
        lat_mod_q[e] <= {MCH_CHEST_DF_W{1'b0}};
        lat_div_q[e] <= {MCH_CHEST_IDX_W{1'b0}};
      end
      for (e = 0; e < MCH_CHEST_PAT_NUM; e = e + 1) begin
        pattern_q[e] <= {MCH_PAT_W{1'b0}};
      end
    end else begin
      pat_vld_q <= {pat_vld_q[0], 1'b0};
      pat_idx_q[0] <= pat_q[3:0];
      pat_idx_q[1] <= pat_idx_q[0];
      if (pat_vld_q[1]) begin
        pattern_q[pat_idx_q[1]] <= pat_reduced;
      end

      case (state_q)
        ST_IDLE: begin
          if (setup_start) begin
            state_q <= ST_TAPS;
            step_q  <= 5'd0;
          end
        end
        ST_TAPS: begin
          setup_c0 <= MCH_CHEST_FIR_UNITY - (c_sum <<< 1);
          if (k_issue) begin
            step_q <= step_q;
          end else if (step_q == 5'd7) begin
            state_q <= ST_DIV;
            step_q <= 5'd0;
            div_job_q <= 2'd0;
            div_rem_q <= {1'b1, 28'd0};
            div_quo_q <= {(MCH_CHEST_RHO_W - 1) {1'b0}};
          end else begin
            step_q <= step_q + 5'd1;
          end
        end
        ST_DIV: begin
          div_rem_q <= div_rem_d;
          div_quo_q <= div_quo_d[MCH_CHEST_RHO_W-2:0];
          if (step_q == DIV_LAST) begin
            step_q <= 5'd0;
            if (div_job_q == 2'd0) begin
              if (setup_boost == {MCH_CHEST_RHO_W{1'b0}}) begin
                setup_rho <= {MCH_CHEST_RHO_W{1'b0}};
              end else if (setup_boost <= BOOST_SAT) begin
                setup_rho <= RHO_MAX;
              end else begin
                setup_rho <= div_quo_d;
              end
            end else begin
              lat_mod_q[div_job_q] <= div_rem_d[MCH_CHEST_DF_W-1:0];
              lat_div_q[div_job_q] <= div_quo_d[MCH_CHEST_IDX_W-1:0];
            end
            if (div_job_q == 2'd3) begin
              state_q <= ST_PAT;
              pat_q   <= 5'd0;
            end else begin
              div_job_q <= div_job_q + 2'd1;
            end
          end else begin
            step_q <= step_q + 5'd1;
          end
          if ((step_q == DIV_LAST) && (div_job_q != 2'd3)) begin
            div_rem_q <= (div_job_q == 2'd0) ? {15'd0, {1'b0, quarter_start}} :
                (div_job_q == 2'd1) ? {15'd0, {quarter_start, 1'b0}} :
                {15'd0, {1'b0, quarter_start} + {quarter_start, 1'b0}};
            div_quo_q <= {(MCH_CHEST_RHO_W - 1) {1'b0}};
          end
        end
        ST_PAT: begin
          pat_vld_q[0] <= 1'b1;
          pat_q <= pat_q + 5'd1;
          if (pat_q == 5'd15) begin
            state_q <= ST_DONE;
            step_q  <= 5'd0;
          end
        end
        default: begin
          if (step_q != 5'd3) begin
            step_q <= step_q + 5'd1;
          end
          if (setup_start) begin
            state_q <= ST_TAPS;
            step_q  <= 5'd0;
          end
        end
      endcase
    end
  end

  assign setup_done = (state_q == ST_DONE) & (step_q == 5'd3);

  genvar q;
  generate
    for (q = 1; q <= 3; q = q + 1) begin : g_lat
      assign setup_lat_mod[(q-1)*MCH_CHEST_DF_W+:MCH_CHEST_DF_W]   = lat_mod_q[q];
      assign setup_lat_div[(q-1)*MCH_CHEST_IDX_W+:MCH_CHEST_IDX_W] = lat_div_q[q];
    end
    for (q = 0; q < MCH_CHEST_PAT_NUM; q = q + 1) begin : g_pat
      assign setup_pattern[q*MCH_PAT_W+:MCH_PAT_W] = pattern_q[q];
    end
  endgenerate

endmodule
