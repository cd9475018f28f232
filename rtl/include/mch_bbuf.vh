// Burst buffer localparams (include after mch_all.vh)

localparam integer MCH_BBUF_WORDS = MCH_BUF_DEPTH / 2;
localparam integer MCH_BBUF_WAW = MCH_BUF_AW - 1;
localparam integer MCH_BBUF_WORD_W = 2 * MCH_SAMPLE_W;
localparam integer MCH_BBUF_IDX_W = 32;
localparam integer MCH_BBUF_MARGIN = 8;
localparam integer MCH_BBUF_LOST_LIMIT = MCH_BUF_DEPTH - MCH_BBUF_MARGIN;
localparam integer MCH_BBUF_QUEUE_DEPTH = 8;
localparam integer MCH_BBUF_QUEUE_AW = 3;
localparam integer MCH_BBUF_ROOM_LIMIT = MCH_BBUF_QUEUE_DEPTH - 2;
localparam integer MCH_BBUF_PEND_W = 16;
localparam integer MCH_BBUF_DSYM_W = 16;
localparam integer MCH_BBUF_STEP_NUM = 8;
localparam integer MCH_BBUF_STEP_AW = 3;
localparam integer MCH_BBUF_STEP_AGE_LOG2 = 20;
localparam integer MCH_BBUF_REC_DEPTH = 32;
localparam integer MCH_BBUF_REC_AW = 5;

// sequencer states
localparam integer MCH_BBUF_ST_W = 3;
localparam [2:0] MCH_BBUF_ST_IDLE = 3'd0;
localparam [2:0] MCH_BBUF_ST_CTX0 = 3'd1;
localparam [2:0] MCH_BBUF_ST_CTX1 = 3'd2;
localparam [2:0] MCH_BBUF_ST_SETUP = 3'd3;
localparam [2:0] MCH_BBUF_ST_READ = 3'd4;
localparam [2:0] MCH_BBUF_ST_CTX2 = 3'd5;
localparam [2:0] MCH_BBUF_ST_PLACE = 3'd6;
