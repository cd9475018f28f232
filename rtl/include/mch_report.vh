// Machias-OFDM burst report layout, one 256-bit beat (include after mch_defs.vh)

localparam integer MCH_RPT_W = 256;

localparam integer MCH_RPT_TAG_LSB = 0;
localparam integer MCH_RPT_STATUS_LSB = 16;
localparam integer MCH_RPT_G_LSB = 20;
localparam integer MCH_RPT_CTX_LSB = 25;
localparam integer MCH_RPT_FLAGS_LSB = 32;
localparam integer MCH_RPT_PEAK_LSB = 48;
localparam integer MCH_RPT_TIMING_LSB = 64;
localparam integer MCH_RPT_FRAC_LSB = 128;
localparam integer MCH_RPT_FINE_LSB = 144;
localparam integer MCH_RPT_NSYM_LSB = 160;
localparam integer MCH_RPT_SLIPS_LSB = 176;
localparam integer MCH_RPT_STUFFS_LSB = 184;
localparam integer MCH_RPT_NV_LSB = 192;
localparam integer MCH_RPT_COUNT_W = 8;
