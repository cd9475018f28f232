// Machias-OFDM context record and record store readers (include after mch_desc.vh and mch_regs.vh)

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

// record store readers, in round-robin order; the first MCH_RECP_UNITS are ports of the controller
localparam integer MCH_RECP_CDET = 0;
localparam integer MCH_RECP_DCOR = 1;
localparam integer MCH_RECP_IOFF = 2;
localparam integer MCH_RECP_CHEST = 3;
localparam integer MCH_RECP_TRACK = 4;
localparam integer MCH_RECP_UNITS = 5;
localparam integer MCH_RECP_JOB = 5;
localparam integer MCH_RECP_REPORT = 6;
localparam integer MCH_RECP_NUM = 7;
localparam integer MCH_RECP_W = 3;

// record port: data MCH_REC_LAT cycles after the grant, grant at most MCH_REC_WAIT_MAX cycles after the request
localparam integer MCH_REC_LAT = MCH_RAM_LAT + 1;
localparam integer MCH_REC_WAIT_MAX = 9;

// record RAMs: descriptor and shadow words, and the binding
localparam integer MCH_REC_DESC_W = MCH_CTX_BIND_LSB;
localparam integer MCH_REC_BIND_W = 128;

// fractional estimator's fields, passed by the double correlator with its decision
localparam integer MCH_FCFG_NLOG2_LSB = 0;
localparam integer MCH_FCFG_CP_LSB = MCH_FCFG_NLOG2_LSB + MCH_NLOG2_W;
localparam integer MCH_FCFG_PAIRS_LSB = MCH_FCFG_CP_LSB + MCH_CP_W;
localparam integer MCH_FCFG_SPACING_LSB = MCH_FCFG_PAIRS_LSB + MCH_PAIRS_W;
localparam integer MCH_FCFG_START_LSB = MCH_FCFG_SPACING_LSB + MCH_SPACING_W;
localparam integer MCH_FCFG_DOPP_LSB = MCH_FCFG_START_LSB + 32;
localparam integer MCH_FCFG_RAMP_LSB = MCH_FCFG_DOPP_LSB + 32;
localparam integer MCH_FCFG_WEIGHTS_LSB = MCH_FCFG_RAMP_LSB + MCH_RAMP_W;
localparam integer MCH_FCFG_WEIGHTS_W = 24;
localparam integer MCH_FCFG_W = MCH_FCFG_WEIGHTS_LSB + MCH_FCFG_WEIGHTS_W;
