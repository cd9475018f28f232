// One chain of one channel-pass stream: full-band and short-preamble LS, their
// combination, the seven-tap smoother with ramp-rotated taps, the residual power
// of interior bins and the adjacent-bin slope term. It runs every cycle and a
// flush input (used low) enters as zero, so the control only delays its own flags.
module mch_chest_lane (
    clk,
    lane_y2,
    lane_code2,
    lane_y1,
    lane_code1,
    lane_comb,
    lane_used,
    lane_c0,
    lane_c1,
    lane_c2,
    lane_c3,
    lane_a1,
    lane_a2,
    lane_a3,
    lane_b1,
    lane_b2,
    lane_b3,
    lane_kr,
    lane_ki,
    lane_hs,
    lane_pow,
    lane_inner,
    lane_slope_re,
    lane_slope_im
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  input wire clk;
  input wire [MCH_CPLX_W-1:0] lane_y2;
  input wire [MCH_QPSK_W-1:0] lane_code2;
  input wire [MCH_CPLX_W-1:0] lane_y1;
  input wire [MCH_QPSK_W-1:0] lane_code1;
  input wire lane_comb;
  input wire lane_used;
  input signed [MCH_CHEST_W0_W-1:0] lane_c0;
  input signed [MCH_CHEST_TAP_W-1:0] lane_c1;
  input signed [MCH_CHEST_TAP_W-1:0] lane_c2;
  input signed [MCH_CHEST_TAP_W-1:0] lane_c3;
  input signed [MCH_CHEST_RTAP_W-1:0] lane_a1;
  input signed [MCH_CHEST_RTAP_W-1:0] lane_a2;
  input signed [MCH_CHEST_RTAP_W-1:0] lane_a3;
  input signed [MCH_CHEST_RTAP_W-1:0] lane_b1;
  input signed [MCH_CHEST_RTAP_W-1:0] lane_b2;
  input signed [MCH_CHEST_RTAP_W-1:0] lane_b3;
  input signed [MCH_CHEST_K_W-1:0] lane_kr;
  input signed [MCH_CHEST_K_W-1:0] lane_ki;
  output wire [MCH_CPLX_W-1:0] lane_hs;
  output wire [MCH_CHEST_POW_W-1:0] lane_pow;
  output wire lane_inner;
  output signed [MCH_CHEST_SLOPE_W-1:0] lane_slope_re;
  output signed [MCH_CHEST_SLOPE_W-1:0] lane_slope_im;

  localparam integer WIN = 7;
  localparam integer CTR = 3;
  localparam integer FP_W = MCH_CHEST_LS_W + 16;
  localparam integer SH_W = MCH_CHEST_LS_W + MCH_CHEST_K_W + 1;
  localparam integer CP_W = MCH_CHEST_W0_W + MCH_CHEST_LS_W;
  localparam integer TP_W = MCH_CHEST_RTAP_W + MCH_CHEST_SUM_W;
  localparam integer SL_W = 2 * MCH_CHEST_LS_W + 1;
  localparam signed [FP_W-1:0] RND_F = {{(FP_W - 15) {1'b0}}, 1'b1, 14'd0};
  localparam signed [SH_W-1:0] RND_SH = {{(SH_W - 16) {1'b0}}, 1'b1, 15'd0};
  localparam signed [MCH_CHEST_SUM_W-1:0] RND_C = {{(MCH_CHEST_SUM_W - 1) {1'b0}}, 1'b1};
  localparam signed [MCH_CHEST_ACC_W-1:0] RND_H = {{(MCH_CHEST_ACC_W - 10) {1'b0}}, 1'b1, 9'd0};
  localparam signed [MCH_FFT_W-1:0] POS_MAX = 16'sh7FFF;
  localparam signed [MCH_FFT_W-1:0] NEG_MAX = 16'sh8000;

  integer i;

  // saturate to 16 bits
  function [MCH_FFT_W-1:0] sat16;
    input signed [MCH_CHEST_ACC_W-1:0] value;
    begin
      if (value > $signed({{(MCH_CHEST_ACC_W - MCH_FFT_W) {1'b0}}, POS_MAX})) begin
        sat16 = POS_MAX;
      end else if (value < $signed({{(MCH_CHEST_ACC_W - MCH_FFT_W) {1'b1}}, NEG_MAX})) begin
        sat16 = NEG_MAX;
      end else begin
        sat16 = value[MCH_FFT_W-1:0];
      end
    end
  endfunction

  // stage 1: inputs
  reg signed [MCH_FFT_W-1:0] y2re_s1;
  reg signed [MCH_FFT_W-1:0] y2im_s1;
  reg signed [MCH_FFT_W-1:0] y1re_s1;
  reg signed [MCH_FFT_W-1:0] y1im_s1;
  reg [MCH_QPSK_W-1:0] code2_s1;
  reg [MCH_QPSK_W-1:0] code1_s1;
  reg [3:0] comb_q;
  reg [3:0] used_q;

  always @(posedge clk) begin
    y2re_s1  <= lane_y2[MCH_FFT_W-1:0];
    y2im_s1  <= lane_y2[MCH_CPLX_W-1:MCH_FFT_W];
    y1re_s1  <= lane_y1[MCH_FFT_W-1:0];
    y1im_s1  <= lane_y1[MCH_CPLX_W-1:MCH_FFT_W];
    code2_s1 <= lane_code2;
    code1_s1 <= lane_code1;
    comb_q   <= {comb_q[2:0], lane_comb};
    used_q   <= {used_q[2:0], lane_used};
  end

  // stage 2: multiply by the conjugate sign pattern
  wire signed [MCH_CHEST_LS_W-1:0] y2re_x = {y2re_s1[MCH_FFT_W-1], y2re_s1};
  wire signed [MCH_CHEST_LS_W-1:0] y2im_x = {y2im_s1[MCH_FFT_W-1], y2im_s1};
  wire signed [MCH_CHEST_LS_W-1:0] y1re_x = {y1re_s1[MCH_FFT_W-1], y1re_s1};
  wire signed [MCH_CHEST_LS_W-1:0] y1im_x = {y1im_s1[MCH_FFT_W-1], y1im_s1};
  wire signed [MCH_CHEST_LS_W-1:0] y2re_i = code2_s1[0] ? -y2re_x : y2re_x;
  wire signed [MCH_CHEST_LS_W-1:0] y2im_q = code2_s1[1] ? -y2im_x : y2im_x;
  wire signed [MCH_CHEST_LS_W-1:0] y2im_i = code2_s1[0] ? -y2im_x : y2im_x;
  wire signed [MCH_CHEST_LS_W-1:0] y2re_q = code2_s1[1] ? -y2re_x : y2re_x;
  wire signed [MCH_CHEST_LS_W-1:0] y1re_i = code1_s1[0] ? -y1re_x : y1re_x;
  wire signed [MCH_CHEST_LS_W-1:0] y1im_q = code1_s1[1] ? -y1im_x : y1im_x;
  wire signed [MCH_CHEST_LS_W-1:0] y1im_i = code1_s1[0] ? -y1im_x : y1im_x;
  wire signed [MCH_CHEST_LS_W-1:0] y1re_q = code1_s1[1] ? -y1re_x : y1re_x;

  reg signed  [MCH_CHEST_LS_W-1:0] ure_s2;
  reg signed  [MCH_CHEST_LS_W-1:0] uim_s2;
  reg signed  [MCH_CHEST_LS_W-1:0] vre_s2;
  reg signed  [MCH_CHEST_LS_W-1:0] vim_s2;

  always @(posedge clk) begin
    ure_s2 <= y2re_i + y2im_q;
    uim_s2 <= y2im_i - y2re_q;
    vre_s2 <= y1re_i + y1im_q;
    vim_s2 <= y1im_i - y1re_q;
  end

  // stage 3: products
  reg signed [FP_W-1:0] fre_s3;
  reg signed [FP_W-1:0] fim_s3;
  reg signed [FP_W-1:0] vrkr_s3;
  reg signed [FP_W-1:0] viki_s3;
  reg signed [FP_W-1:0] vrki_s3;
  reg signed [FP_W-1:0] vikr_s3;

  always @(posedge clk) begin
    fre_s3  <= ure_s2 * MCH_CHEST_INV_SQRT2;
    fim_s3  <= uim_s2 * MCH_CHEST_INV_SQRT2;
    vrkr_s3 <= vre_s2 * lane_kr;
    viki_s3 <= vim_s2 * lane_ki;
    vrki_s3 <= vre_s2 * lane_ki;
    vikr_s3 <= vim_s2 * lane_kr;
  end

  // stage 4: round the full-band and short estimates
  // Only the rounded middle bits are kept; the range analysis bounds the top.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FP_W-1:0] fre_rnd = fre_s3 + RND_F;
  wire signed [FP_W-1:0] fim_rnd = fim_s3 + RND_F;
  wire signed [SH_W-1:0] shre_sum = {vrkr_s3[FP_W-1], vrkr_s3} - {viki_s3[FP_W-1], viki_s3} + RND_SH;
  wire signed [SH_W-1:0] shim_sum = {vrki_s3[FP_W-1], vrki_s3} + {vikr_s3[FP_W-1], vikr_s3} + RND_SH;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [MCH_CHEST_LS_W-1:0] fre_s4;
  reg signed [MCH_CHEST_LS_W-1:0] fim_s4;
  reg signed [MCH_CHEST_LS_W-1:0] shre_s4;
  reg signed [MCH_CHEST_LS_W-1:0] shim_s4;

  always @(posedge clk) begin
    fre_s4  <= fre_rnd[15+:MCH_CHEST_LS_W];
    fim_s4  <= fim_rnd[15+:MCH_CHEST_LS_W];
    shre_s4 <= shre_sum[16+:MCH_CHEST_LS_W];
    shim_s4 <= shim_sum[16+:MCH_CHEST_LS_W];
  end

  // stage 5: combined estimate into the window
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MCH_CHEST_SUM_W-1:0] cre_sum = {fre_s4[MCH_CHEST_LS_W-1], fre_s4} +
      {shre_s4[MCH_CHEST_LS_W-1], shre_s4} + RND_C;
  wire signed [MCH_CHEST_SUM_W-1:0] cim_sum = {fim_s4[MCH_CHEST_LS_W-1], fim_s4} +
      {shim_s4[MCH_CHEST_LS_W-1], shim_s4} + RND_C;
  /* verilator lint_on UNUSEDSIGNAL */
  wire comb_s4 = comb_q[3];
  wire used_s4 = used_q[3];

  reg signed [MCH_CHEST_LS_W-1:0] win_re_q[0:WIN-1];
  reg signed [MCH_CHEST_LS_W-1:0] win_im_q[0:WIN-1];
  reg [WIN-1:0] win_cnt_q;
  reg signed [MCH_CHEST_LS_W-1:0] f_re_s5;
  reg signed [MCH_CHEST_LS_W-1:0] f_im_s5;
  reg signed [MCH_CHEST_LS_W-1:0] fprev_re_s5;
  reg signed [MCH_CHEST_LS_W-1:0] fprev_im_s5;

  always @(posedge clk) begin
    for (i = WIN - 1; i > 0; i = i - 1) begin
      win_re_q[i] <= win_re_q[i-1];
      win_im_q[i] <= win_im_q[i-1];
    end
    if (!used_s4) begin
      win_re_q[0] <= {MCH_CHEST_LS_W{1'b0}};
      win_im_q[0] <= {MCH_CHEST_LS_W{1'b0}};
    end else if (comb_s4) begin
      win_re_q[0] <= cre_sum[MCH_CHEST_SUM_W-1:1];
      win_im_q[0] <= cim_sum[MCH_CHEST_SUM_W-1:1];
    end else begin
      win_re_q[0] <= fre_s4;
      win_im_q[0] <= fim_s4;
    end
    win_cnt_q <= {win_cnt_q[WIN-2:0], used_s4};
    f_re_s5 <= fre_s4;
    f_im_s5 <= fim_s4;
    fprev_re_s5 <= f_re_s5;
    fprev_im_s5 <= f_im_s5;
  end

  // stage 6: symmetric sums and the folded centre weight
  reg signed [MCH_CHEST_SUM_W-1:0] sum_re_s6[1:3];
  reg signed [MCH_CHEST_SUM_W-1:0] sum_im_s6[1:3];
  reg signed [MCH_CHEST_SUM_W-1:0] dif_re_s6[1:3];
  reg signed [MCH_CHEST_SUM_W-1:0] dif_im_s6[1:3];
  reg signed [MCH_CHEST_W0_W-1:0] w0_s6;
  reg signed [MCH_CHEST_LS_W-1:0] hc_re_s6;
  reg signed [MCH_CHEST_LS_W-1:0] hc_im_s6;
  reg cnt_s6;
  reg inner_s6;

  wire signed [MCH_CHEST_W0_W-1:0] tap_x[1:3];
  wire signed [MCH_CHEST_SUM_W-1:0] hp_re[1:3];
  wire signed [MCH_CHEST_SUM_W-1:0] hp_im[1:3];
  wire signed [MCH_CHEST_SUM_W-1:0] hm_re[1:3];
  wire signed [MCH_CHEST_SUM_W-1:0] hm_im[1:3];
  wire signed [MCH_CHEST_W0_W-1:0] fold_p[1:3];
  wire signed [MCH_CHEST_W0_W-1:0] fold_m[1:3];

  assign tap_x[1] = {{(MCH_CHEST_W0_W - MCH_CHEST_TAP_W) {lane_c1[MCH_CHEST_TAP_W-1]}}, lane_c1};
  assign tap_x[2] = {{(MCH_CHEST_W0_W - MCH_CHEST_TAP_W) {lane_c2[MCH_CHEST_TAP_W-1]}}, lane_c2};
  assign tap_x[3] = {{(MCH_CHEST_W0_W - MCH_CHEST_TAP_W) {lane_c3[MCH_CHEST_TAP_W-1]}}, lane_c3};

  genvar tp;
  generate
    for (tp = 1; tp <= CTR; tp = tp + 1) begin : g_tap
      assign hp_re[tp] = win_cnt_q[CTR-tp] ? {win_re_q[CTR-tp][MCH_CHEST_LS_W-1], win_re_q[CTR-tp]} : {MCH_CHEST_SUM_W{1'b0}};
      assign hp_im[tp] = win_cnt_q[CTR-tp] ? {win_im_q[CTR-tp][MCH_CHEST_LS_W-1], win_im_q[CTR-tp]} : {MCH_CHEST_SUM_W{1'b0}};
      assign hm_re[tp] = win_cnt_q[CTR+tp] ? {win_re_q[CTR+tp][MCH_CHEST_LS_W-1], win_re_q[CTR+tp]} : {MCH_CHEST_SUM_W{1'b0}};
      assign hm_im[tp] = win_cnt_q[CTR+tp] ? {win_im_q[CTR+tp][MCH_CHEST_LS_W-1], win_im_q[CTR+tp]} : {MCH_CHEST_SUM_W{1'b0}};
      assign fold_p[tp] = win_cnt_q[CTR-tp] ? {MCH_CHEST_W0_W{1'b0}} : tap_x[tp];
      assign fold_m[tp] = win_cnt_q[CTR+tp] ? {MCH_CHEST_W0_W{1'b0}} : tap_x[tp];

      always @(posedge clk) begin
        sum_re_s6[tp] <= hp_re[tp] + hm_re[tp];
        sum_im_s6[tp] <= hp_im[tp] + hm_im[tp];
        dif_re_s6[tp] <= hp_re[tp] - hm_re[tp];
        dif_im_s6[tp] <= hp_im[tp] - hm_im[tp];
      end
    end
  endgenerate

  always @(posedge clk) begin
    w0_s6 <= lane_c0 + (fold_p[1] + fold_m[1]) + (fold_p[2] + fold_m[2]) + (fold_p[3] + fold_m[3]);
    hc_re_s6 <= win_re_q[CTR];
    hc_im_s6 <= win_im_q[CTR];
    cnt_s6 <= win_cnt_q[CTR];
    inner_s6 <= &win_cnt_q;
  end

  // Stage 7: smoother partial products. Each data operand is split at bit 9
  // into a signed high part and an unsigned low part, so no stage holds a full
  // multiplier and its final adder.
  localparam integer SM_LO_W = 9;
  localparam integer TPH_W = MCH_CHEST_RTAP_W + MCH_CHEST_SUM_W - SM_LO_W;
  localparam integer TPL_W = MCH_CHEST_RTAP_W + SM_LO_W + 1;
  localparam integer CPH_W = MCH_CHEST_W0_W + MCH_CHEST_LS_W - SM_LO_W;
  localparam integer CPL_W = MCH_CHEST_W0_W + SM_LO_W + 1;

  wire signed [MCH_CHEST_RTAP_W-1:0] tap_a[1:3];
  wire signed [MCH_CHEST_RTAP_W-1:0] tap_b[1:3];
  assign tap_a[1] = lane_a1;
  assign tap_a[2] = lane_a2;
  assign tap_a[3] = lane_a3;
  assign tap_b[1] = lane_b1;
  assign tap_b[2] = lane_b2;
  assign tap_b[3] = lane_b3;

  reg signed [CPH_W-1:0] cen_re_hi_s7;
  reg signed [CPH_W-1:0] cen_im_hi_s7;
  reg signed [CPL_W-1:0] cen_re_lo_s7;
  reg signed [CPL_W-1:0] cen_im_lo_s7;
  reg signed [TPH_W-1:0] asum_re_hi_s7[1:3];
  reg signed [TPH_W-1:0] asum_im_hi_s7[1:3];
  reg signed [TPH_W-1:0] bdif_im_hi_s7[1:3];
  reg signed [TPH_W-1:0] bdif_re_hi_s7[1:3];
  reg signed [TPL_W-1:0] asum_re_lo_s7[1:3];
  reg signed [TPL_W-1:0] asum_im_lo_s7[1:3];
  reg signed [TPL_W-1:0] bdif_im_lo_s7[1:3];
  reg signed [TPL_W-1:0] bdif_re_lo_s7[1:3];
  reg signed [MCH_CHEST_LS_W-1:0] hc_re_s7;
  reg signed [MCH_CHEST_LS_W-1:0] hc_im_s7;
  reg cnt_s7;

  wire signed [MCH_CHEST_LS_W-SM_LO_W-1:0] hc_re_hi = hc_re_s6[MCH_CHEST_LS_W-1:SM_LO_W];
  wire signed [MCH_CHEST_LS_W-SM_LO_W-1:0] hc_im_hi = hc_im_s6[MCH_CHEST_LS_W-1:SM_LO_W];
  wire signed [SM_LO_W:0] hc_re_lo = {1'b0, hc_re_s6[SM_LO_W-1:0]};
  wire signed [SM_LO_W:0] hc_im_lo = {1'b0, hc_im_s6[SM_LO_W-1:0]};

  genvar pp;
  generate
    for (pp = 1; pp <= CTR; pp = pp + 1) begin : g_part
      wire signed [MCH_CHEST_SUM_W-SM_LO_W-1:0] sre_hi = sum_re_s6[pp][MCH_CHEST_SUM_W-1:SM_LO_W];
      wire signed [MCH_CHEST_SUM_W-SM_LO_W-1:0] sim_hi = sum_im_s6[pp][MCH_CHEST_SUM_W-1:SM_LO_W];
      wire signed [MCH_CHEST_SUM_W-SM_LO_W-1:0] dre_hi = dif_re_s6[pp][MCH_CHEST_SUM_W-1:SM_LO_W];
      wire signed [MCH_CHEST_SUM_W-SM_LO_W-1:0] dim_hi = dif_im_s6[pp][MCH_CHEST_SUM_W-1:SM_LO_W];
      wire signed [SM_LO_W:0] sre_lo = {1'b0, sum_re_s6[pp][SM_LO_W-1:0]};
      wire signed [SM_LO_W:0] sim_lo = {1'b0, sum_im_s6[pp][SM_LO_W-1:0]};
      wire signed [SM_LO_W:0] dre_lo = {1'b0, dif_re_s6[pp][SM_LO_W-1:0]};
      wire signed [SM_LO_W:0] dim_lo = {1'b0, dif_im_s6[pp][SM_LO_W-1:0]};

      always @(posedge clk) begin
        asum_re_hi_s7[pp] <= tap_a[pp] * sre_hi;
        asum_im_hi_s7[pp] <= tap_a[pp] * sim_hi;
        bdif_im_hi_s7[pp] <= tap_b[pp] * dim_hi;
        bdif_re_hi_s7[pp] <= tap_b[pp] * dre_hi;
        asum_re_lo_s7[pp] <= tap_a[pp] * sre_lo;
        asum_im_lo_s7[pp] <= tap_a[pp] * sim_lo;
        bdif_im_lo_s7[pp] <= tap_b[pp] * dim_lo;
        bdif_re_lo_s7[pp] <= tap_b[pp] * dre_lo;
      end
    end
  endgenerate

  always @(posedge clk) begin
    cen_re_hi_s7 <= w0_s6 * hc_re_hi;
    cen_im_hi_s7 <= w0_s6 * hc_im_hi;
    cen_re_lo_s7 <= w0_s6 * hc_re_lo;
    cen_im_lo_s7 <= w0_s6 * hc_im_lo;
    hc_re_s7 <= hc_re_s6;
    hc_im_s7 <= hc_im_s6;
    cnt_s7 <= cnt_s6;
  end

  // stage 8: whole smoother products
  function signed [TP_W-1:0] tap_whole;
    input signed [TPH_W-1:0] high;
    input signed [TPL_W-1:0] low;
    begin
      tap_whole = {high, {SM_LO_W{1'b0}}} + {{(TP_W - TPL_W) {low[TPL_W-1]}}, low};
    end
  endfunction

  function signed [CP_W-1:0] cen_whole;
    input signed [CPH_W-1:0] high;
    input signed [CPL_W-1:0] low;
    begin
      cen_whole = {high, {SM_LO_W{1'b0}}} + {{(CP_W - CPL_W) {low[CPL_W-1]}}, low};
    end
  endfunction

  reg signed [CP_W-1:0] cen_re_s8;
  reg signed [CP_W-1:0] cen_im_s8;
  reg signed [TP_W-1:0] asum_re_s8[1:3];
  reg signed [TP_W-1:0] asum_im_s8[1:3];
  reg signed [TP_W-1:0] bdif_im_s8[1:3];
  reg signed [TP_W-1:0] bdif_re_s8[1:3];
  reg signed [MCH_CHEST_LS_W-1:0] hc_re_s8;
  reg signed [MCH_CHEST_LS_W-1:0] hc_im_s8;
  reg cnt_s8;

  generate
    for (pp = 1; pp <= CTR; pp = pp + 1) begin : g_whole
      always @(posedge clk) begin
        asum_re_s8[pp] <= tap_whole(asum_re_hi_s7[pp], asum_re_lo_s7[pp]);
        asum_im_s8[pp] <= tap_whole(asum_im_hi_s7[pp], asum_im_lo_s7[pp]);
        bdif_im_s8[pp] <= tap_whole(bdif_im_hi_s7[pp], bdif_im_lo_s7[pp]);
        bdif_re_s8[pp] <= tap_whole(bdif_re_hi_s7[pp], bdif_re_lo_s7[pp]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    cen_re_s8 <= cen_whole(cen_re_hi_s7, cen_re_lo_s7);
    cen_im_s8 <= cen_whole(cen_im_hi_s7, cen_im_lo_s7);
    hc_re_s8 <= hc_re_s7;
    hc_im_s8 <= hc_im_s7;
    cnt_s8 <= cnt_s7;
  end

  // stage 9: partial sums
  reg signed [MCH_CHEST_ACC_W-1:0] part_re_s9[0:3];
  reg signed [MCH_CHEST_ACC_W-1:0] part_im_s9[0:3];
  reg signed [MCH_CHEST_LS_W-1:0] hc_re_s9;
  reg signed [MCH_CHEST_LS_W-1:0] hc_im_s9;
  reg cnt_s9;

  always @(posedge clk) begin
    part_re_s9[0] <= {{(MCH_CHEST_ACC_W - CP_W) {cen_re_s8[CP_W-1]}}, cen_re_s8} + {{(MCH_CHEST_ACC_W - TP_W) {asum_re_s8[1][TP_W-1]}}, asum_re_s8[1]};
    part_re_s9[1] <= {{(MCH_CHEST_ACC_W - TP_W) {bdif_im_s8[1][TP_W-1]}}, bdif_im_s8[1]} + {{(MCH_CHEST_ACC_W - TP_W) {asum_re_s8[2][TP_W-1]}}, asum_re_s8[2]};
    part_re_s9[2] <= {{(MCH_CHEST_ACC_W - TP_W) {bdif_im_s8[2][TP_W-1]}}, bdif_im_s8[2]} + {{(MCH_CHEST_ACC_W - TP_W) {asum_re_s8[3][TP_W-1]}}, asum_re_s8[3]};
    part_re_s9[3] <= {{(MCH_CHEST_ACC_W - TP_W) {bdif_im_s8[3][TP_W-1]}}, bdif_im_s8[3]};
    part_im_s9[0] <= {{(MCH_CHEST_ACC_W - CP_W) {cen_im_s8[CP_W-1]}}, cen_im_s8} + {{(MCH_CHEST_ACC_W - TP_W) {asum_im_s8[1][TP_W-1]}}, asum_im_s8[1]};
    part_im_s9[1] <= {{(MCH_CHEST_ACC_W - TP_W) {asum_im_s8[2][TP_W-1]}}, asum_im_s8[2]} - {{(MCH_CHEST_ACC_W - TP_W) {bdif_re_s8[1][TP_W-1]}}, bdif_re_s8[1]};
    part_im_s9[2] <= {{(MCH_CHEST_ACC_W - TP_W) {asum_im_s8[3][TP_W-1]}}, asum_im_s8[3]} - {{(MCH_CHEST_ACC_W - TP_W) {bdif_re_s8[2][TP_W-1]}}, bdif_re_s8[2]};
    part_im_s9[3] <= -{{(MCH_CHEST_ACC_W - TP_W) {bdif_re_s8[3][TP_W-1]}}, bdif_re_s8[3]};
    hc_re_s9 <= hc_re_s8;
    hc_im_s9 <= hc_im_s8;
    cnt_s9 <= cnt_s8;
  end

  // stage 10: totals
  reg signed [MCH_CHEST_ACC_W-1:0] tot_re_s10;
  reg signed [MCH_CHEST_ACC_W-1:0] tot_im_s10;
  reg signed [MCH_CHEST_LS_W-1:0] hc_re_s10;
  reg signed [MCH_CHEST_LS_W-1:0] hc_im_s10;
  reg cnt_s10;

  always @(posedge clk) begin
    tot_re_s10 <= part_re_s9[0] + part_re_s9[1] + part_re_s9[2] + part_re_s9[3];
    tot_im_s10 <= part_im_s9[0] + part_im_s9[1] + part_im_s9[2] + part_im_s9[3];
    hc_re_s10 <= hc_re_s9;
    hc_im_s10 <= hc_im_s9;
    cnt_s10 <= cnt_s9;
  end

  // stage 11: round and saturate
  wire signed [MCH_CHEST_ACC_W-1:0] tot_re_rnd = tot_re_s10 + RND_H;
  wire signed [MCH_CHEST_ACC_W-1:0] tot_im_rnd = tot_im_s10 + RND_H;

  reg [MCH_FFT_W-1:0] hs_re_s11;
  reg [MCH_FFT_W-1:0] hs_im_s11;
  reg signed [MCH_CHEST_LS_W-1:0] hc_re_s11;
  reg signed [MCH_CHEST_LS_W-1:0] hc_im_s11;

  always @(posedge clk) begin
    if (cnt_s10) begin
      hs_re_s11 <= sat16(tot_re_rnd >>> 10);
      hs_im_s11 <= sat16(tot_im_rnd >>> 10);
    end else begin
      hs_re_s11 <= {MCH_FFT_W{1'b0}};
      hs_im_s11 <= {MCH_FFT_W{1'b0}};
    end
    hc_re_s11 <= hc_re_s10;
    hc_im_s11 <= hc_im_s10;
  end

  // stage 12: residual
  wire signed [MCH_CHEST_LS_W:0] res_re = {hc_re_s11[MCH_CHEST_LS_W-1], hc_re_s11} -
      {{(MCH_CHEST_LS_W + 1 - MCH_FFT_W) {hs_re_s11[MCH_FFT_W-1]}}, hs_re_s11};
  wire signed [MCH_CHEST_LS_W:0] res_im = {hc_im_s11[MCH_CHEST_LS_W-1], hc_im_s11} -
      {{(MCH_CHEST_LS_W + 1 - MCH_FFT_W) {hs_im_s11[MCH_FFT_W-1]}}, hs_im_s11};

  reg [MCH_CPLX_W-1:0] hs_s12;
  reg signed [MCH_FFT_W-1:0] e_re_s12;
  reg signed [MCH_FFT_W-1:0] e_im_s12;

  always @(posedge clk) begin
    hs_s12   <= {hs_im_s11, hs_re_s11};
    e_re_s12 <= sat16({{(MCH_CHEST_ACC_W - MCH_CHEST_LS_W - 1) {res_re[MCH_CHEST_LS_W]}}, res_re});
    e_im_s12 <= sat16({{(MCH_CHEST_ACC_W - MCH_CHEST_LS_W - 1) {res_im[MCH_CHEST_LS_W]}}, res_im});
  end

  // stages 13 and 14: residual power, rounded to 2^8
  localparam [2*MCH_FFT_W:0] RND_POW = {{(2 * MCH_FFT_W - 7) {1'b0}}, 1'b1, 7'd0};
  reg [2*MCH_FFT_W-1:0] e_re2_s13;
  reg [2*MCH_FFT_W-1:0] e_im2_s13;
  reg [MCH_CHEST_POW_W-1:0] pow_s14;
  // The sum of two squares of saturated 16-bit values stays below 2^31.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*MCH_FFT_W:0] pow_sum = {1'b0, e_re2_s13} + {1'b0, e_im2_s13} + RND_POW;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    e_re2_s13 <= e_re_s12 * e_re_s12;
    e_im2_s13 <= e_im_s12 * e_im_s12;
    pow_s14   <= pow_sum[8+:MCH_CHEST_POW_W];
  end

  // interior flag, aligned with the power
  reg [14:7] inner_q;

  always @(posedge clk) begin
    inner_q <= {inner_q[13:7], inner_s6};
  end

  assign lane_hs = hs_s12;
  assign lane_pow = pow_s14;
  assign lane_inner = inner_q[14];

  // Slope term F[k] * conj(F[k-1]). Each 17 x 17 product is split at bit 9 of
  // F[k-1] into two registered partial products, so no stage holds a full
  // multiplier and its final adder.
  localparam integer LO_W = 9;
  localparam integer HI_W = MCH_CHEST_LS_W - LO_W;
  localparam integer PH_W = MCH_CHEST_LS_W + HI_W;
  localparam integer PL_W = MCH_CHEST_LS_W + LO_W + 1;
  wire signed [HI_W-1:0] prev_re_hi = fprev_re_s5[MCH_CHEST_LS_W-1:LO_W];
  wire signed [HI_W-1:0] prev_im_hi = fprev_im_s5[MCH_CHEST_LS_W-1:LO_W];
  wire signed [  LO_W:0] prev_re_lo = {1'b0, fprev_re_s5[LO_W-1:0]};
  wire signed [  LO_W:0] prev_im_lo = {1'b0, fprev_im_s5[LO_W-1:0]};

  reg signed  [PH_W-1:0] rr_hi_s6;
  reg signed  [PH_W-1:0] ii_hi_s6;
  reg signed  [PH_W-1:0] ir_hi_s6;
  reg signed  [PH_W-1:0] ri_hi_s6;
  reg signed  [PL_W-1:0] rr_lo_s6;
  reg signed  [PL_W-1:0] ii_lo_s6;
  reg signed  [PL_W-1:0] ir_lo_s6;
  reg signed  [PL_W-1:0] ri_lo_s6;

  always @(posedge clk) begin
    rr_hi_s6 <= f_re_s5 * prev_re_hi;
    ii_hi_s6 <= f_im_s5 * prev_im_hi;
    ir_hi_s6 <= f_im_s5 * prev_re_hi;
    ri_hi_s6 <= f_re_s5 * prev_im_hi;
    rr_lo_s6 <= f_re_s5 * prev_re_lo;
    ii_lo_s6 <= f_im_s5 * prev_im_lo;
    ir_lo_s6 <= f_im_s5 * prev_re_lo;
    ri_lo_s6 <= f_re_s5 * prev_im_lo;
  end

  // stage 7: whole products, their sum and the 2^-12 scale
  function signed [SL_W:0] hi_ext;
    input signed [PH_W-1:0] value;
    begin
      hi_ext = {{(SL_W + 1 - PH_W - LO_W) {value[PH_W-1]}}, value, {LO_W{1'b0}}};
    end
  endfunction

  function signed [SL_W:0] lo_ext;
    input signed [PL_W-1:0] value;
    begin
      lo_ext = {{(SL_W + 1 - PL_W) {value[PL_W-1]}}, value};
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SL_W:0] sl_re_sum = hi_ext(
      rr_hi_s6
  ) + lo_ext(
      rr_lo_s6
  ) + hi_ext(
      ii_hi_s6
  ) + lo_ext(
      ii_lo_s6
  );
  wire signed [SL_W:0] sl_im_sum = hi_ext(
      ir_hi_s6
  ) + lo_ext(
      ir_lo_s6
  ) - hi_ext(
      ri_hi_s6
  ) - lo_ext(
      ri_lo_s6
  );
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [MCH_CHEST_SLOPE_W-1:0] sl_re_s7;
  reg signed [MCH_CHEST_SLOPE_W-1:0] sl_im_s7;

  always @(posedge clk) begin
    sl_re_s7 <= sl_re_sum[12+:MCH_CHEST_SLOPE_W];
    sl_im_s7 <= sl_im_sum[12+:MCH_CHEST_SLOPE_W];
  end

  assign lane_slope_re = sl_re_s7;
  assign lane_slope_im = sl_im_s7;

endmodule
