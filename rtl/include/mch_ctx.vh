// Machias-OFDM context record and context read ports (include after mch_desc.vh and mch_regs.vh)

// record: descriptor, shadow registers latched at arming, binding written at detection
localparam integer MCH_CTX_DESC_LSB = 0;
localparam integer MCH_CTX_SHD_LSB = MCH_CTX_DESC_LSB + MCH_DESC_W;
localparam integer MCH_CTX_BIND_LSB = MCH_CTX_SHD_LSB + MCH_SHD_W;
localparam integer MCH_BIND_TIMING_LSB = MCH_CTX_BIND_LSB;
localparam integer MCH_BIND_FRAC_LSB = MCH_BIND_TIMING_LSB + MCH_TIME_W;
localparam integer MCH_BIND_PEAK_LSB = MCH_BIND_FRAC_LSB + MCH_FRAC_W;
localparam integer MCH_BIND_FLAGS_LSB = MCH_BIND_PEAK_LSB + MCH_PEAK_W;
localparam integer MCH_BIND_VALID_BIT = MCH_BIND_FLAGS_LSB + MCH_FLAGS_W;
localparam integer MCH_CTX_REC_W = MCH_BIND_VALID_BIT + 1;

// context read ports, one per consumer, registered with one cycle of latency
localparam integer MCH_CTXP_CDET = 0;
localparam integer MCH_CTXP_DCOR = 1;
localparam integer MCH_CTXP_FRAC = 2;
localparam integer MCH_CTXP_BBUF = 3;
localparam integer MCH_CTXP_DEROT = 4;
localparam integer MCH_CTXP_REORDER = 5;
localparam integer MCH_CTXP_IOFF = 6;
localparam integer MCH_CTXP_CHEST = 7;
localparam integer MCH_CTXP_TRACK = 8;
localparam integer MCH_CTXP_OUT = 9;
localparam integer MCH_CTXP_NUM = 10;
