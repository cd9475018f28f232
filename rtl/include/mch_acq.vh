// Machias-OFDM acquisition: coarse detector, double correlator, fractional estimator

// coarse detector
localparam integer MCH_ACQ_TAPS = 4;
localparam integer MCH_ACQ_TAP_ENTRY_W = MCH_ACQ_TAPS * MCH_SAMPLE_W;
localparam integer MCH_ACQ_TAP_DEPTH = 512;
localparam integer MCH_ACQ_TAP_AW = 9;
localparam integer MCH_ACQ_PROD_W = 2 * MCH_ADC_W;
localparam integer MCH_ACQ_TERM_W = MCH_ACQ_PROD_W + 1;
localparam integer MCH_ACQ_DELTA_W = MCH_ACQ_TERM_W + 1;
localparam integer MCH_ACQ_CSUM_W = MCH_ACQ_DELTA_W + 2;
localparam integer MCH_ACQ_ACC_W = 38;
localparam integer MCH_ACQ_Q_W = MCH_ACQ_ACC_W + 3;
localparam integer MCH_ACQ_SHIFT_W = 6;
localparam [MCH_ACQ_SHIFT_W-1:0] MCH_ACQ_MSB_TOP = 6'd37;
localparam integer MCH_ACQ_MANT_W = 18;
localparam integer MCH_ACQ_RECIP_W = 17;
localparam integer MCH_ACQ_RECIP_IDX_W = 8;
localparam integer MCH_ACQ_NUM_W = 18;
localparam integer MCH_ACQ_NUM_FRAC = 15;
localparam integer MCH_ACQ_MET_FRAC = 16;
localparam integer MCH_ACQ_LAG_PART_W = MCH_CPLX_W / 2;
localparam integer MCH_ACQ_LAG_FRAC = 14;
localparam integer MCH_ACQ_COUNT_W = MCH_NLOG2_MAX + 2;
localparam integer MCH_ACQ_CDET_LATENCY = 23;
// energy floor f C N, with C up to 4 chains
localparam integer MCH_ACQ_FLOOR_CHAINS_W = MCH_DET_FLOOR_W + 2;
localparam integer MCH_ACQ_FLOOR_W = MCH_ACQ_FLOOR_CHAINS_W + MCH_NLOG2_MAX;

// gain compensation: v COMP[j] 2^(e + 8) / 2^22, |k| <= 96 codes
localparam integer MCH_ACQ_COMP_MANT_W = 15;
localparam integer MCH_ACQ_COMP_SHIFT_MAX = 16;
localparam integer MCH_ACQ_COMP_FRAC = 22;
localparam integer MCH_ACQ_COMP_LIMIT = 96;

// double correlator
localparam integer MCH_ACQ_SC_ENTRY_W = 2 * MCH_MET_W;
localparam integer MCH_ACQ_SC_DEPTH = 256;
localparam integer MCH_ACQ_SC_AW = 8;
localparam integer MCH_ACQ_SPROD_W = 20;
localparam integer MCH_ACQ_S_W = 30;
localparam integer MCH_ACQ_T_W = 32;
// bit length of the first pass's own term, kept beside T in every curve entry
localparam integer MCH_ACQ_E0_W = 5;
localparam integer MCH_ACQ_ENTRY_W = MCH_ACQ_T_W + MCH_ACQ_E0_W;
localparam integer MCH_ACQ_CURVE_WORDS = MCH_CURVE_DEPTH / 2;
localparam integer MCH_ACQ_CURVE_AW = 12;
localparam integer MCH_ACQ_IDX_W = 14;
localparam integer MCH_ACQ_REL_W = 25;
localparam integer MCH_ACQ_PASS_W = 3;
localparam integer MCH_ACQ_DELTA_POS_W = 24;
localparam integer MCH_ACQ_LAGSUM_W = 20;
localparam integer MCH_ACQ_LAG_ENTRY_W = 6 * MCH_ACQ_LAGSUM_W;
// lag record: W' + g <= 3,072 entries from g positions before the opening, in 2,048 words
localparam integer MCH_ACQ_LAG_WORDS = 2048;
localparam integer MCH_ACQ_LAG_AW = 11;
localparam integer MCH_ACQ_FRAC_REG_W = 16;
localparam integer MCH_ACQ_THRESH_W = 18;
localparam integer MCH_ACQ_KCP_W = 13;
localparam integer MCH_ACQ_DIV_W = 16;
localparam integer MCH_ACQ_SIZE_W = 13;
localparam integer MCH_ACQ_HOLD_LATENCY = 38;

// back-off: z = floor((cN 2^nlog2 + 4 cCP CP + 2^15) / 2^16), |z| < 2^13
localparam integer MCH_ACQ_BO_COEF_W = 16;
localparam integer MCH_ACQ_BO_FRAC = 16;
localparam integer MCH_ACQ_BO_PROD_W = MCH_ACQ_BO_COEF_W + MCH_NLOG2_MAX;
localparam integer MCH_ACQ_BO_SUM_W = MCH_ACQ_BO_PROD_W + 2;
localparam integer MCH_ACQ_BO_W = MCH_ACQ_BO_SUM_W - MCH_ACQ_BO_FRAC;
localparam [MCH_ACQ_BO_SUM_W-1:0] MCH_ACQ_BO_HALF = 30'h0000_8000;

// fractional estimator
localparam integer MCH_ACQ_ANGLE_W = 32;
localparam integer MCH_ACQ_CORDIC_W = 26;
localparam integer MCH_ACQ_CORDIC_ITER = 20;
localparam integer MCH_ACQ_WEIGHT_W = 8;
localparam integer MCH_ACQ_E_W = 18;
localparam integer MCH_ACQ_THIRD = 21845;
localparam integer MCH_ACQ_FRAC_LATENCY = 33;

// arc tangent of 2^-i in 2^-32 cycles, rounded to nearest
localparam [20*MCH_ACQ_ANGLE_W-1:0] MCH_ACQ_ATAN_TABLE = {
  32'd1304,
  32'd2608,
  32'd5215,
  32'd10430,
  32'd20861,
  32'd41722,
  32'd83443,
  32'd166886,
  32'd333772,
  32'd667544,
  32'd1335087,
  32'd2670163,
  32'd5340245,
  32'd10679838,
  32'd21354465,
  32'd42667331,
  32'd85004756,
  32'd167458907,
  32'd316933406,
  32'd536870912
};
