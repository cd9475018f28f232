// Machias-OFDM global widths, kinds and tag layouts (include inside a module body)

// chains and samples (complex words are {Q, I} with I in the low half, chain c at [c*W +: W])
localparam integer MCH_CHAINS = 4;
localparam integer MCH_ADC_W = 12;
localparam integer MCH_SAMPLE_W = 2 * MCH_ADC_W;
localparam integer MCH_TIME_W = 64;
localparam integer MCH_REL_W = 32;

// numerology
localparam integer MCH_NLOG2_W = 4;
localparam integer MCH_NLOG2_MIN = 8;
localparam integer MCH_NLOG2_MAX = 12;
localparam integer MCH_NMAX = 4096;
localparam integer MCH_BIN_W = 12;
localparam integer MCH_CP_W = 11;
localparam integer MCH_CP_MIN = 16;
localparam integer MCH_SYM_W = 12;
// channel-store block index, blocks of 256 bins
localparam integer MCH_CHEST_BLOCK_W = 6;
localparam integer MCH_USED_W = 12;
localparam integer MCH_GRID_W = 10;
localparam integer MCH_LATTICE_W = 9;

// acquisition
localparam integer MCH_WIN_W = 12;
localparam integer MCH_WIN_MAX = 2048;
localparam integer MCH_SPAN_W = 12;
// binding region: lead of an arming, and the allowance before its earliest opening
localparam integer MCH_ARM_LEAD_W = 12;
localparam integer MCH_REACH_EARLY = 80;
// largest difference of bit length between the first and last passes' own terms at the peak
localparam integer MCH_PASS_SPREAD = 3;
// DC checkpoints every 2^MCH_DC_CKPT_LOG2 sample times, for snapshots that take an older estimate
localparam integer MCH_DC_CKPT_LOG2 = 9;
localparam integer MCH_CURVE_DEPTH = 8192;
localparam integer MCH_PAIRS_W = 3;
localparam integer MCH_PAIRS_MAX = 5;
localparam integer MCH_SPACING_W = 8;
localparam integer MCH_PHASE_W = 32;
localparam integer MCH_RAMP_W = 32;
localparam integer MCH_FRAC_W = 16;
localparam integer MCH_FRAC_FRAC = 13;
localparam integer MCH_PEAK_W = 16;
localparam integer MCH_G_W = 5;
localparam integer MCH_G_MIN = -9;
localparam integer MCH_G_MAX = 9;
localparam integer MCH_FINE_W = 16;
localparam integer MCH_FINE_FRAC = 8;
localparam integer MCH_MET_W = 18;
localparam integer MCH_LAG_W = 18;
localparam integer MCH_LAGACC_W = 24;
localparam integer MCH_DELTA_W = 2;
localparam [1:0] MCH_SLIP_NONE = 2'b00;
localparam [1:0] MCH_SLIP_LATER = 2'b01;
localparam [1:0] MCH_SLIP_EARLIER = 2'b11;

// burst buffer
localparam integer MCH_BUF_DEPTH = 16384;
localparam integer MCH_BUF_AW = 14;
localparam integer MCH_BACKLOG_LIMIT = 14336;
localparam integer MCH_STALL_MARGIN = 2048;

// frequency-domain data
localparam integer MCH_FFT_W = 16;
localparam integer MCH_CPLX_W = 2 * MCH_FFT_W;
localparam integer MCH_NV_W = 16;
localparam integer MCH_LLR_W = 6;
localparam integer MCH_LLR_NUM = 8;
localparam integer MCH_GAIN_W = 8;
localparam integer MCH_EPOCH_W = 4;
localparam integer MCH_SHIFT_W = 12;

// correction delay D in windows by FFT size (burst buffer, Corrections)
localparam integer MCH_FB_DELAY_W = 5;
localparam integer MCH_FB_DELAY_256 = 20;
localparam integer MCH_FB_DELAY_512 = 11;
localparam integer MCH_FB_DELAY_1024 = 7;
localparam integer MCH_FB_DELAY_2048 = 5;
localparam integer MCH_FB_DELAY_4096 = 4;

// contexts
localparam integer MCH_CTX_NUM = 56;
localparam integer MCH_CTX_W = 6;
localparam integer MCH_CTX_CODES = 1 << MCH_CTX_W;

// RAM wrapper read latency (macro plus output register)
localparam integer MCH_RAM_LAT = 2;

// modulation codes
localparam [1:0] MCH_MOD_QPSK = 2'd0;
localparam [1:0] MCH_MOD_QAM16 = 2'd1;
localparam [1:0] MCH_MOD_QAM64 = 2'd2;
localparam [1:0] MCH_MOD_QAM256 = 2'd3;

// symbol kinds carried in the window tag
localparam integer MCH_KIND_W = 2;
localparam [1:0] MCH_KIND_SHORT = 2'd0;
localparam [1:0] MCH_KIND_FULL = 2'd1;
localparam [1:0] MCH_KIND_DATA = 2'd2;

// bin classes after the FFT
localparam integer MCH_CLASS_W = 2;
localparam [1:0] MCH_CLASS_NULL = 2'd0;
localparam [1:0] MCH_CLASS_DATA = 2'd1;
localparam [1:0] MCH_CLASS_PILOT = 2'd2;

// window tag: travels with every sample from the reader to the output
localparam integer MCH_TAG_CTX_LSB = 0;
localparam integer MCH_TAG_KIND_LSB = MCH_TAG_CTX_LSB + MCH_CTX_W;
localparam integer MCH_TAG_SYM_LSB = MCH_TAG_KIND_LSB + MCH_KIND_W;
localparam integer MCH_TAG_LAST_BIT = MCH_TAG_SYM_LSB + MCH_SYM_W;
localparam integer MCH_TAG_BAD_BIT = MCH_TAG_LAST_BIT + 1;
localparam integer MCH_TAG_AGC_BIT = MCH_TAG_BAD_BIT + 1;
localparam integer MCH_TAG_SHIFT_LSB = MCH_TAG_AGC_BIT + 1;
localparam integer MCH_TAG_EPOCH_LSB = MCH_TAG_SHIFT_LSB + MCH_SHIFT_W;
localparam integer MCH_TAG_NLOG2_LSB = MCH_TAG_EPOCH_LSB + MCH_EPOCH_W;
localparam integer MCH_TAG_W = MCH_TAG_NLOG2_LSB + MCH_NLOG2_W;

// output stream user bits
localparam integer MCH_OUT_USER_W = 8;
localparam integer MCH_OUT_USER_BURST_FIRST = 0;
localparam integer MCH_OUT_USER_SYM_FIRST = 1;
localparam integer MCH_OUT_USER_TERMINATOR = 2;
localparam integer MCH_OUT_USER_HEADER = 3;

// report status codes
localparam integer MCH_STATUS_W = 4;
localparam [3:0] MCH_STATUS_OK = 4'd0;
localparam [3:0] MCH_STATUS_TIMEOUT = 4'd1;
localparam [3:0] MCH_STATUS_INVALID = 4'd2;
localparam [3:0] MCH_STATUS_LATE = 4'd3;
localparam [3:0] MCH_STATUS_ABORT = 4'd4;
localparam [3:0] MCH_STATUS_OVERFLOW = 4'd5;

// report flag bits
localparam integer MCH_FLAGS_W = 16;
localparam integer MCH_FLAG_LATE_OPEN = 0;
localparam integer MCH_FLAG_G_EDGE = 1;
localparam integer MCH_FLAG_OFFSET_RANGE = 2;
localparam integer MCH_FLAG_AGC_STEP = 3;
localparam integer MCH_FLAG_AGC_SHORT_DROP = 4;
localparam integer MCH_FLAG_AGC_FULL_INVALID = 5;
localparam integer MCH_FLAG_TVALID_ERR = 6;
localparam integer MCH_FLAG_TIME_ERR = 7;
localparam integer MCH_FLAG_FINE_SHIFT = 8;
localparam integer MCH_FLAG_WINDOW_CLAMP = 9;
