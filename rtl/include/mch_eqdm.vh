// Equalizer, demapper and sync-only formatter local parameters (include after mch_all.vh)

// output items inside the last stage
localparam integer MCH_EQ_ITEM_W = 2;
localparam [1:0] MCH_EQ_ITEM_DATA = 2'd0;
localparam [1:0] MCH_EQ_ITEM_TERM = 2'd1;
localparam [1:0] MCH_EQ_ITEM_HEADER = 2'd2;
localparam [1:0] MCH_EQ_ITEM_SILENT = 2'd3;

// context record fields used by the last stage
localparam integer MCH_EQ_MASK_LSB = MCH_CTX_DESC_LSB + MCH_DESC_CHAINS_LSB;
localparam integer MCH_EQ_MOD_LSB = MCH_CTX_DESC_LSB + MCH_DESC_MOD_LSB;
localparam integer MCH_EQ_SCALE_LSB = MCH_CTX_SHD_LSB + 32 * MCH_SHD_LLR_SCALE;
localparam integer MCH_EQ_SCALE_W = 16;

// reciprocal: 16-bit normalised input, 6-bit seed index, 17-bit result
localparam integer MCH_EQ_RCP_IN_W = 16;
localparam integer MCH_EQ_RCP_OUT_W = 17;
localparam integer MCH_EQ_SEED_AW = 6;
localparam integer MCH_EQ_SEED_W = 16;
localparam integer MCH_EQ_RCP_LAT = 4;
localparam integer MCH_EQ_LZ_W = 4;

// datapath widths
localparam integer MCH_EQ_HW_W = 17;
localparam integer MCH_EQ_PROD_W = 34;
localparam integer MCH_EQ_SUM_W = 37;
localparam integer MCH_EQ_Q_W = 6;
localparam integer MCH_EQ_NORM_W = 18;
localparam integer MCH_EQ_X_W = 16;
localparam integer MCH_EQ_CK_W = 17;
localparam integer MCH_EQ_U_W = 16;
localparam integer MCH_EQ_GAIN_W = 17;
localparam integer MCH_EQ_EXP_W = 7;
localparam integer MCH_EQ_LLR_MAX = 31;

// hold-back framer
localparam integer MCH_EQ_USER_W = 2;

// output queue: holds every item in flight through the pipeline
localparam integer MCH_EQ_OUTQ_DEPTH = 32;
localparam integer MCH_EQ_OUTQ_AW = 5;

// sync-only output queue: the formatter has no arithmetic pipeline, so 8 items of 278 bits cover
// its credit loop and keep the queue in flops under the 4,096-bit limit for register arrays
localparam integer MCH_SYM_OUTQ_DEPTH = 8;
localparam integer MCH_SYM_OUTQ_AW = 3;
