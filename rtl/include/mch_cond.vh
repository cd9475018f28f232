// Input conditioner localparams (include after mch_all.vh)

localparam integer MCH_COND_DC_ACC_W = 28;
localparam integer MCH_COND_Y_W = 14;
localparam integer MCH_COND_COEF_W = 16;
localparam integer MCH_COND_COEF_FRAC = 14;
localparam integer MCH_COND_PROD_W = MCH_COND_Y_W + MCH_COND_COEF_W;
localparam integer MCH_COND_SQ_W = 2 * MCH_ADC_W;
localparam integer MCH_COND_ACC_W = 40;
localparam integer MCH_COND_LOG_W = 14;
localparam integer MCH_COND_LOG_FRAC = 8;
localparam integer MCH_COND_ERR_W = 18;
localparam integer MCH_COND_SINCE_W = 18;
localparam integer MCH_COND_OFFSET_W = 10;
localparam integer MCH_COND_PERIOD_MIN = 32;
localparam integer MCH_COND_UPDATE_SLOT = 16;
localparam integer MCH_COND_METER_MIN = 8;
localparam integer MCH_COND_METER_MAX = 16;
localparam integer MCH_COND_WIN_W = 17;
localparam integer MCH_COND_LATENCY = 5;
localparam integer MCH_COND_GAIN_MAX = 255;
localparam [MCH_COND_COEF_W-1:0] MCH_COND_COEF_ONE = 16'h4000;
