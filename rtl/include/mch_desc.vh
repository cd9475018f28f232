// Machias-OFDM job descriptor layout, one 256-bit beat (include after mch_defs.vh)

localparam integer MCH_DESC_W = 256;

localparam integer MCH_DESC_TAG_LSB = 0;
localparam integer MCH_DESC_TAG_W = 16;
localparam integer MCH_DESC_NLOG2_LSB = 16;
localparam integer MCH_DESC_CHAINS_LSB = 20;
localparam integer MCH_DESC_MOD_LSB = 24;
localparam integer MCH_DESC_TSET_BIT = 26;
localparam integer MCH_DESC_PRESET_EN_BIT = 27;
localparam integer MCH_DESC_PAIRS_LSB = 28;
localparam integer MCH_DESC_CP_LSB = 32;
localparam integer MCH_DESC_WIN_LSB = 44;
localparam integer MCH_DESC_SPACING_LSB = 56;
localparam integer MCH_DESC_START_LSB = 64;
localparam integer MCH_DESC_NDATA_LSB = 128;
localparam integer MCH_DESC_USED_LSB = 144;
localparam integer MCH_DESC_PSPACE_LSB = 160;
localparam integer MCH_DESC_PSPACE_W = 6;
localparam integer MCH_DESC_PPERIOD_LSB = 168;
localparam integer MCH_DESC_PPERIOD_W = 5;
localparam integer MCH_DESC_PRESET_LSB = 176;
localparam integer MCH_DESC_DOPPLER_LSB = 192;
localparam integer MCH_DESC_RAMP_LSB = 224;

// legal ranges
localparam integer MCH_DESC_PSPACE_MIN = 8;
localparam integer MCH_DESC_PSPACE_MAX = 32;
localparam integer MCH_DESC_PPERIOD_MIN = 1;
localparam integer MCH_DESC_PPERIOD_MAX = 16;

// smallest legal CP per FFT size, L(N), never above N/8
localparam integer MCH_CP_LOW_256 = 32;
localparam integer MCH_CP_LOW_512 = 32;
localparam integer MCH_CP_LOW_1024 = 48;
localparam integer MCH_CP_LOW_2048 = 64;
localparam integer MCH_CP_LOW_4096 = 96;
