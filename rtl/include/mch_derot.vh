// Derotator localparams (include after mch_all.vh)

localparam integer MCH_DEROT_REL_S_W = 26;
localparam integer MCH_DEROT_MAG_W = MCH_DEROT_REL_S_W - 1;
localparam integer MCH_DEROT_MAG_LO_W = 13;
localparam integer MCH_DEROT_SQ_SHIFT = 18;
localparam integer MCH_DEROT_IDX_W = 12;
localparam integer MCH_DEROT_QUARTER_W = MCH_DEROT_IDX_W - 2;
localparam integer MCH_DEROT_TABLE_AW = MCH_DEROT_QUARTER_W + 1;
localparam integer MCH_DEROT_TABLE_W = 16;
localparam integer MCH_DEROT_OUT_SHIFT = 12;
localparam integer MCH_DEROT_FRAC_BASE = MCH_PHASE_W - MCH_FRAC_FRAC;
localparam integer MCH_DEROT_QUEUE_DEPTH = 16;
localparam integer MCH_DEROT_QUEUE_AW = 4;
localparam integer MCH_DEROT_STAGES = 13;
localparam [MCH_PHASE_W-1:0] MCH_DEROT_PHASE_HALF = 32'h0008_0000;
