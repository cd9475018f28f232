// Machias-OFDM register offsets and shadow block layout (include after mch_defs.vh)

localparam integer MCH_AXI_AW = 16;
localparam integer MCH_AXI_DW = 32;

// global, immediate
localparam [15:0] MCH_REG_ID = 16'h0000;
localparam [15:0] MCH_REG_BUILD = 16'h0004;
localparam [15:0] MCH_REG_CTRL = 16'h0008;
localparam [15:0] MCH_REG_STATUS = 16'h000C;
localparam [15:0] MCH_REG_IRQ_STATUS = 16'h0010;
localparam [15:0] MCH_REG_IRQ_ENABLE = 16'h0014;
localparam [15:0] MCH_REG_CHAIN_ERR = 16'h0018;
localparam [15:0] MCH_REG_TABLE_BUSY = 16'h001C;
localparam [15:0] MCH_REG_ABORT = 16'h0020;
localparam [15:0] MCH_REG_BUF_PEAK = 16'h0024;

localparam [31:0] MCH_ID_VALUE = 32'h4D43_4801;

// conditioner, immediate, one block of 16 words per chain
localparam [15:0] MCH_REG_COND_BASE = 16'h0100;
localparam [15:0] MCH_REG_COND_STRIDE = 16'h0040;
localparam integer MCH_COND_WORDS = 8;
localparam integer MCH_COND_CFG_W = MCH_COND_WORDS * 32;
localparam integer MCH_COND_CTRL = 0;
localparam integer MCH_COND_DC = 1;
localparam integer MCH_COND_IQ_A = 2;
localparam integer MCH_COND_IQ_B = 3;
localparam integer MCH_COND_AGC_TARGET = 4;
localparam integer MCH_COND_AGC_TIMING = 5;
localparam integer MCH_COND_AGC_SETTLE = 6;
localparam integer MCH_COND_METER = 7;
// read-only words of the conditioner block (word index from the chain base)
localparam integer MCH_COND_GAIN_RO = 8;
localparam integer MCH_COND_PWR_RO = 9;
localparam integer MCH_COND_I2_RO = 10;
localparam integer MCH_COND_Q2_RO = 11;
localparam integer MCH_COND_IQ_RO = 12;
localparam integer MCH_COND_STAT_W = 5 * 32;

// shadowed per-burst registers, latched into the context at arming
localparam [15:0] MCH_REG_SHD_BASE = 16'h0200;
localparam integer MCH_SHD_WORDS = 16;
localparam integer MCH_SHD_W = MCH_SHD_WORDS * 32;
localparam integer MCH_SHD_EDGE_X = 0;
localparam integer MCH_SHD_EDGE_Y = 1;
localparam integer MCH_SHD_BACKOFF = 2;
localparam integer MCH_SHD_SPAN = 3;
localparam integer MCH_SHD_THRESH = 4;
localparam integer MCH_SHD_FRAC_WEIGHTS = 5;
localparam integer MCH_SHD_FINE_THRESH = 6;
localparam integer MCH_SHD_CE_FIR0 = 7;
localparam integer MCH_SHD_CE_FIR1 = 8;
localparam integer MCH_SHD_CE_UPDATE = 9;
localparam integer MCH_SHD_PILOT_BOOST = 10;
localparam integer MCH_SHD_TRK_LOOP = 11;
localparam integer MCH_SHD_TRK_HYST = 12;
localparam integer MCH_SHD_LLR_SCALE = 13;
localparam integer MCH_SHD_DET_SCALE = 14;
localparam integer MCH_SHD_DET_FLOOR = 15;

// table sets
localparam [15:0] MCH_REG_TSET_BASE = 16'h4000;
localparam [15:0] MCH_REG_TSET_STRIDE = 16'h4000;
localparam [15:0] MCH_TBL_X1_OFS = 16'h0000;
localparam [15:0] MCH_TBL_X2_OFS = 16'h0400;
localparam [15:0] MCH_TBL_PN_OFS = 16'h0800;
localparam [15:0] MCH_TBL_PAT_OFS = 16'h0A00;
localparam [15:0] MCH_TBL_V_OFS = 16'h2000;
localparam integer MCH_V_W = 38;
localparam integer MCH_PAT_W = 5;
localparam integer MCH_QPSK_W = 2;

// table read ports (word addresses, read latency MCH_RAM_LAT)
localparam integer MCH_TBL_X1_AW = 10;
localparam integer MCH_TBL_X2_AW = 8;
localparam integer MCH_TBL_X2_DW = 32;
localparam integer MCH_TBL_PN_AW = 7;
localparam integer MCH_TBL_PN_DW = 32;
localparam integer MCH_TBL_PAT_AW = 4;
localparam integer MCH_TBL_V_AW = 10;

// conditioner word fields
localparam integer MCH_COND_CTRL_DC_EN = 0;
localparam integer MCH_COND_CTRL_IQ_EN = 1;
localparam integer MCH_COND_CTRL_AGC_EN = 2;
localparam integer MCH_COND_CTRL_METER_EN = 3;
localparam integer MCH_COND_CTRL_GAIN_LSB = 8;
localparam integer MCH_COND_DC_SHIFT_LSB = 0;
localparam integer MCH_COND_DC_SHIFT_W = 4;
localparam integer MCH_COND_IQ_LO_LSB = 0;
localparam integer MCH_COND_IQ_HI_LSB = 16;
localparam integer MCH_COND_TARGET_LSB = 0;
localparam integer MCH_COND_TARGET_W = 16;
localparam integer MCH_COND_DEADBAND_LSB = 16;
localparam integer MCH_COND_DEADBAND_W = 8;
localparam integer MCH_COND_MAXSTEP_LSB = 24;
localparam integer MCH_COND_MAXSTEP_W = 8;
localparam integer MCH_COND_PERIOD_LSB = 0;
localparam integer MCH_COND_PERIOD_W = 16;
localparam integer MCH_COND_LATENCY_LSB = 16;
localparam integer MCH_COND_LATENCY_W = 16;
localparam integer MCH_COND_SETTLE_LSB = 0;
localparam integer MCH_COND_SETTLE_W = 16;
localparam integer MCH_COND_METER_LOG2_LSB = 0;
localparam integer MCH_COND_METER_LOG2_W = 5;
// read-only GAIN word of a chain
localparam integer MCH_COND_GAIN_HOLD_BIT = 8;
localparam integer MCH_COND_GAIN_BLANK_BIT = 9;
localparam integer MCH_COND_GAIN_STEPS_LSB = 16;
localparam integer MCH_COND_GAIN_STEPS_W = 16;

// back-off word fields: size coefficient (16 fraction bits), CP coefficient (14 fraction bits)
localparam integer MCH_BACKOFF_SIZE_LSB = 0;
localparam integer MCH_BACKOFF_CP_LSB = 16;

// reset values: conditioner words
localparam [31:0] MCH_COND_RESET_CTRL = 32'h0000_4009;
localparam [31:0] MCH_COND_RESET_DC = 32'h0000_000A;
localparam [31:0] MCH_COND_RESET_IQ_A = 32'h0000_4000;
localparam [31:0] MCH_COND_RESET_IQ_B = 32'h4000_0000;
localparam [31:0] MCH_COND_RESET_AGC_TARGET = 32'h0410_1200;
localparam [31:0] MCH_COND_RESET_AGC_TIMING = 32'h0040_0400;
localparam [31:0] MCH_COND_RESET_AGC_SETTLE = 32'h0000_0040;
localparam [31:0] MCH_COND_RESET_METER = 32'h0000_0010;

// reset values: shadowed words
localparam [31:0] MCH_SHD_RESET_EDGE_X = 32'h0000_D000;
localparam [31:0] MCH_SHD_RESET_EDGE_Y = 32'h0000_F333;
localparam [31:0] MCH_SHD_RESET_BACKOFF = 32'h18A0_FB80;
localparam [31:0] MCH_SHD_RESET_SPAN = 32'h0000_0000;
localparam [31:0] MCH_SHD_RESET_THRESH = 32'h0000_2000;
localparam [31:0] MCH_SHD_RESET_FRAC_WEIGHTS = 32'h0040_4080;
localparam [31:0] MCH_SHD_RESET_FINE_THRESH = 32'h0000_0001;
localparam [31:0] MCH_SHD_RESET_CE_FIR0 = 32'h0092_0092;
localparam [31:0] MCH_SHD_RESET_CE_FIR1 = 32'h0000_0092;
localparam [31:0] MCH_SHD_RESET_CE_UPDATE = 32'h0000_0002;
localparam [31:0] MCH_SHD_RESET_PILOT_BOOST = 32'h0000_5A82;
localparam [31:0] MCH_SHD_RESET_TRK_LOOP = 32'h0000_5304;
localparam [31:0] MCH_SHD_RESET_TRK_HYST = 32'h0000_0020;
localparam [31:0] MCH_SHD_RESET_LLR_SCALE = 32'h0000_0100;
localparam [31:0] MCH_SHD_RESET_DET_SCALE = 32'h0000_0000;
localparam [31:0] MCH_SHD_RESET_DET_FLOOR = 32'h0000_0400;

// DET_FLOOR: coarse detector energy floor, LSB^2 per chain and sample
localparam integer MCH_DET_FLOOR_LSB = 0;
localparam integer MCH_DET_FLOOR_W = 16;

// BUF_PEAK fields: high-water marks of the burst-buffer backlog and of the slots in use
localparam integer MCH_BUF_PEAK_BACKLOG_LSB = 0;
localparam integer MCH_BUF_PEAK_BACKLOG_W = MCH_BUF_AW + 1;
localparam integer MCH_BUF_PEAK_SLOTS_LSB = 16;
localparam integer MCH_BUF_PEAK_SLOTS_W = 7;

// global control fields
localparam integer MCH_CTRL_ENABLE_BIT = 0;
localparam integer MCH_CTRL_CHAIN_EN_LSB = 4;
localparam [31:0] MCH_CTRL_RESET = 32'h0000_00F1;
