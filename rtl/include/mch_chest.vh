// Channel estimator constants (include after mch_all.vh)

localparam integer MCH_CHEST_LS_W = 17;
localparam integer MCH_CHEST_SUM_W = 18;
localparam integer MCH_CHEST_TAP_W = 12;
localparam integer MCH_CHEST_RTAP_W = 13;
localparam integer MCH_CHEST_W0_W = 16;
localparam integer MCH_CHEST_TRIG_W = 18;
localparam integer MCH_CHEST_K_W = 16;
localparam integer MCH_CHEST_PROD_W = 34;
localparam integer MCH_CHEST_ACC_W = 36;
localparam integer MCH_CHEST_POW_W = 24;
localparam integer MCH_CHEST_NVACC_W = 36;
localparam integer MCH_CHEST_SLOPE_W = 23;
localparam integer MCH_CHEST_T_W = 40;
localparam integer MCH_CHEST_DELTA_W = 17;
localparam integer MCH_CHEST_HOLD_DEPTH = 64;
localparam integer MCH_CHEST_HOLD_AW = 6;
localparam integer MCH_CHEST_HOLD_SLICE_W = 64;
localparam integer MCH_CHEST_PF_DEPTH = 4;
localparam integer MCH_CHEST_DQ_DEPTH = 16;
localparam integer MCH_CHEST_DQ_AW = 4;
localparam integer MCH_CHEST_BACK = 6;
localparam integer MCH_CHEST_RHO_W = 16;
localparam integer MCH_CHEST_SHIFT_W = 4;
localparam integer MCH_CHEST_STORE_DEPTH = 1024;
localparam integer MCH_CHEST_STORE_AW = 10;
localparam integer MCH_CHEST_WORD_W = 4 * MCH_CPLX_W;
localparam integer MCH_CHEST_PAT_NUM = 16;
localparam integer MCH_CHEST_DF_W = 6;
localparam integer MCH_CHEST_IDX_W = 10;
localparam integer MCH_CHEST_ANGLE_W = 16;
localparam integer MCH_CHEST_CORDIC_STEPS = 14;
localparam integer MCH_CHEST_COUNT_W = 13;
localparam integer MCH_CHEST_TSUM_W = 14;
localparam integer MCH_CHEST_Q_W = 29;
localparam integer MCH_CHEST_QS_W = 21;
localparam integer MCH_CHEST_VQ_W = 27;
localparam integer MCH_CHEST_DEN_W = 40;

// channel store: 24 blocks of 512 bins (128 words of four bins) per chain
localparam integer MCH_CHEST_BLOCKS = 24;
localparam integer MCH_CHEST_BLK_W = 5;
localparam [MCH_CHEST_BLK_W:0] MCH_CHEST_BLOCKS_ALL = 6'd24;
localparam [MCH_NLOG2_W-1:0] MCH_CHEST_BLK_LOG2 = 4'd9;
localparam integer MCH_CHEST_BLK_AW = 7;
localparam integer MCH_CHEST_BLK_DEPTH = 128;

// Channel store groups of four neighbouring blocks. A read decided in cycle t returns its word on
// the store's output in t + MCH_CHEST_STORE_LAT, and a request of either lane reaches the RAM pins
// in t + MCH_CHEST_STORE_REQ_LAT.
localparam integer MCH_CHEST_GROUPS = 6;
localparam integer MCH_CHEST_GROUP_BLOCKS = 4;
localparam integer MCH_CHEST_GROUP_W = 3;
localparam integer MCH_CHEST_STORE_REQ_LAT = 2;
localparam integer MCH_CHEST_STORE_LAT = 6;

// output pass: taking stages, and the stage a beat leaves when it takes its stored H
localparam integer MCH_CHEST_TAKE_STAGES = 10;
localparam integer MCH_CHEST_HR_STAGE = 6;
localparam integer MCH_CHEST_HRQ_DEPTH = 8;
localparam integer MCH_CHEST_HRQ_AW = 3;

// hold-queue entry: Y, Hr, class, bin, five flags, tag and block
localparam integer MCH_CHEST_HOLD_ENTRY_W = 2 * MCH_CHAINS * MCH_CPLX_W + MCH_CLASS_W + MCH_BIN_W + 5 + MCH_TAG_W + MCH_CHEST_BLK_W;
localparam integer MCH_CHEST_HOLD_SLICES = (MCH_CHEST_HOLD_ENTRY_W + MCH_CHEST_HOLD_SLICE_W - 1) / MCH_CHEST_HOLD_SLICE_W;

// noise scale: mean residual share of the LS noise, in 64ths
localparam [6:0] MCH_CHEST_V_COMBINED = 7'd53;
localparam [6:0] MCH_CHEST_V_DROPPED = 7'd64;
localparam integer MCH_CHEST_NV_FRAC = 22;

// shadow-word fields the estimator reads, bit offsets in the record's shadow words
localparam integer MCH_CHEST_SHD_WORD_W = 32;
localparam integer MCH_CHEST_FIR_C1_LSB = 0;
localparam integer MCH_CHEST_FIR_C2_LSB = 16;
localparam integer MCH_CHEST_FIR_C3_LSB = 0;
localparam integer MCH_CHEST_THRESH_LSB = MCH_CHEST_SHD_WORD_W * MCH_SHD_FINE_THRESH;
localparam integer MCH_CHEST_C1_LSB = MCH_CHEST_SHD_WORD_W * MCH_SHD_CE_FIR0 + MCH_CHEST_FIR_C1_LSB;
localparam integer MCH_CHEST_C2_LSB = MCH_CHEST_SHD_WORD_W * MCH_SHD_CE_FIR0 + MCH_CHEST_FIR_C2_LSB;
localparam integer MCH_CHEST_C3_LSB = MCH_CHEST_SHD_WORD_W * MCH_SHD_CE_FIR1 + MCH_CHEST_FIR_C3_LSB;
localparam integer MCH_CHEST_UPDATE_LSB = MCH_CHEST_SHD_WORD_W * MCH_SHD_CE_UPDATE;
localparam integer MCH_CHEST_BOOST_LSB = MCH_CHEST_SHD_WORD_W * MCH_SHD_PILOT_BOOST;
localparam integer MCH_CHEST_SCALE_LSB = MCH_CHEST_SHD_WORD_W * MCH_SHD_LLR_SCALE;

// last-stage fields sent with every output bin
localparam integer MCH_CHEST_MOD_W = 2;
localparam integer MCH_CHEST_SCALE_W = 16;

// numerology: lane shift n - 2 (quarter), rotation scale 2^(14 - n), tap scale 2^(12 - n)
localparam [MCH_NLOG2_W-1:0] MCH_CHEST_QUARTER_LOG2 = 4'd2;
localparam [MCH_NLOG2_W-1:0] MCH_CHEST_ROT_LOG2 = 4'd14;
localparam [MCH_NLOG2_W-1:0] MCH_CHEST_NLOG2_TOP = 4'd12;

// fixed-point constants
localparam signed [15:0] MCH_CHEST_INV_SQRT2 = 16'sd23170;
localparam signed [15:0] MCH_CHEST_FIR_UNITY = 16'sd1024;

// lane pipeline: cycles from the lane inputs to each output
localparam integer MCH_CHEST_LANE_HS_LAT = 15;
localparam integer MCH_CHEST_LANE_POW_LAT = 17;
localparam integer MCH_CHEST_LANE_SLOPE_LAT = 7;
