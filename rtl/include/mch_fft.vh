// FFT and reorder buffer local parameters (include after mch_all.vh)

// pipeline shape
localparam integer MCH_FFT_STAGES = 12;
localparam integer MCH_FFT_PAIRS_TW = 5;
localparam integer MCH_FFT_POS_W = 12;
localparam integer MCH_FFT_INT_W = 18;
localparam integer MCH_FFT_ICPLX_W = 2 * MCH_FFT_INT_W;
localparam integer MCH_FFT_RAM_MIN_DEPTH = 32;

// twiddle words: 16 fractional bits in 18-bit signed values
localparam integer MCH_FFT_TW_W = 18;
localparam integer MCH_FFT_TW_FRAC = 16;
localparam integer MCH_FFT_TW_ROM_AW = 10;
localparam integer MCH_FFT_TW_ROM_DW = 17;
localparam integer MCH_FFT_TW_EXP_W = 12;
localparam integer MCH_FFT_TW_LAT = 7;

// tag FIFO
localparam integer MCH_FFT_TAGQ_DEPTH = 32;
localparam integer MCH_FFT_TAGQ_AW = 5;

// reorder buffer: a ring of blocks of 2^MCH_NLOG2_MIN bins, three symbols of the largest size
localparam integer MCH_REO_BANKS = 3;
localparam integer MCH_REO_FIFO_DEPTH = 8;
localparam integer MCH_REO_FIFO_AW = 3;
localparam integer MCH_REO_CREDIT_W = 8;
localparam integer MCH_REO_WALK_LAT = MCH_RAM_LAT + 2;
