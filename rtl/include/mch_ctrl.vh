// Burst controller localparams (include after mch_all.vh)

// arming
localparam integer MCH_WARMUP_EXTRA = 64;
// DC snapshot time of a window: open - 2(N + CP) - MCH_DC_SNAP_AHEAD
localparam integer MCH_DC_SNAP_AHEAD = 32;
// DC hold after a bound burst's end time, in samples: the largest legal CP
localparam integer MCH_DC_TAIL = 1024;
localparam integer MCH_DC_TAIL_W = 11;
localparam integer MCH_ARM_LAT = 6;
localparam integer MCH_ABORT_GUARD = 128;
localparam integer MCH_ABORT_GUARD_W = 8;
localparam integer MCH_USED_MIN = 2;


// descriptor queue
localparam integer MCH_DESCQ_DEPTH = 8;
localparam integer MCH_DESCQ_AW = 3;

// slot states
localparam integer MCH_SLOT_W = 3;
localparam [2:0] MCH_SLOT_FREE = 3'd0;
localparam [2:0] MCH_SLOT_CHECK = 3'd1;
localparam [2:0] MCH_SLOT_ARMED = 3'd2;
localparam [2:0] MCH_SLOT_BOUND = 3'd3;
localparam [2:0] MCH_SLOT_DONE = 3'd4;

// table sets
localparam integer MCH_TSET_NUM = 2;
localparam integer MCH_TBL_SEL_W = 3;
localparam [2:0] MCH_TBL_SEL_X1 = 3'd0;
localparam [2:0] MCH_TBL_SEL_X2 = 3'd1;
localparam [2:0] MCH_TBL_SEL_PN = 3'd2;
localparam [2:0] MCH_TBL_SEL_PAT = 3'd3;
localparam [2:0] MCH_TBL_SEL_VLO = 3'd4;
localparam [2:0] MCH_TBL_SEL_VHI = 3'd5;
localparam integer MCH_TBL_IDX_W = 10;
localparam integer MCH_TBL_X1_WORDS = 64;
localparam integer MCH_TBL_X1_WAW = 6;
localparam integer MCH_TBL_X2_WORDS = 256;
localparam integer MCH_TBL_PN_WORDS = 128;
localparam integer MCH_TBL_PAT_WORDS = 16;
localparam integer MCH_TBL_V_WORDS = 2048;
localparam integer MCH_TBL_V_DEPTH = 1024;
localparam integer MCH_QPSK_PER_WORD_LOG2 = 4;

// global register fields
localparam integer MCH_BUILD_SYNC_BIT = 0;
localparam integer MCH_BUILD_CTX_LSB = 8;
localparam integer MCH_BUILD_QUEUE_LSB = 16;
localparam integer MCH_BUILD_CHAINS_LSB = 24;
localparam integer MCH_STATUS_LEVEL_LSB = 0;
localparam integer MCH_STATUS_WINDOW_BIT = 8;
localparam integer MCH_STATUS_READING_BIT = 9;
localparam integer MCH_STATUS_SLOTS_LSB = 16;
localparam integer MCH_STATUS_SLOTS_W = 7;
localparam integer MCH_CHAIN_ERR_TIME_BIT = 8;
localparam integer MCH_ABORT_WINDOW_BIT = 0;
localparam integer MCH_ABORT_BURST_BIT = 1;
localparam integer MCH_SPAN_FIELD_W = 12;

// interrupt status bits
localparam integer MCH_IRQ_W = 8;
localparam integer MCH_IRQ_REPORT = 0;
localparam integer MCH_IRQ_TIMEOUT = 1;
localparam integer MCH_IRQ_INVALID = 2;
localparam integer MCH_IRQ_LATE = 3;
localparam integer MCH_IRQ_ABORT = 4;
localparam integer MCH_IRQ_OVERFLOW = 5;
localparam integer MCH_IRQ_TVALID_ERR = 6;
localparam integer MCH_IRQ_TIME_ERR = 7;

// AXI responses
localparam [1:0] MCH_RESP_OKAY = 2'b00;
localparam [1:0] MCH_RESP_SLVERR = 2'b10;
