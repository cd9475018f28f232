// Integer offset search constants (include after mch_all.vh)

localparam integer MCH_IOFF_HYP = 19;
localparam integer MCH_IOFF_HYP_W = 5;
localparam integer MCH_IOFF_PROD_W = 33;
localparam integer MCH_IOFF_PAIR_W = 35;
localparam integer MCH_IOFF_Z_SHIFT = 6;
localparam integer MCH_IOFF_Z_W = 29;
localparam integer MCH_IOFF_ACC_W = 40;
localparam integer MCH_IOFF_MET_W = 41;
localparam integer MCH_IOFF_PIPE = 7;
localparam integer MCH_IOFF_GRID_DEPTH = 1024;
localparam integer MCH_IOFF_GRID_WORD_W = MCH_CHAINS * MCH_CPLX_W;
localparam [MCH_IOFF_HYP_W-1:0] MCH_IOFF_HYP_LAST = 5'd18;
localparam [MCH_G_W-1:0] MCH_IOFF_G_BIAS = 5'd9;

// grid bins sit every four bins
localparam integer MCH_IOFF_GRID_SHIFT = 2;

// V table field of one step: quarter-turn code c, v = j^c
localparam integer MCH_IOFF_CODE_W = 2;
localparam [MCH_IOFF_CODE_W-1:0] MCH_IOFF_TURN_0 = 2'd0;
localparam [MCH_IOFF_CODE_W-1:0] MCH_IOFF_TURN_1 = 2'd1;
localparam [MCH_IOFF_CODE_W-1:0] MCH_IOFF_TURN_2 = 2'd2;
localparam [MCH_IOFF_CODE_W-1:0] MCH_IOFF_TURN_3 = 2'd3;

// one-hot quarter turn, bit c set for code c
localparam integer MCH_IOFF_TURNS = 4;
localparam [MCH_IOFF_TURNS-1:0] MCH_IOFF_TURN_ONE = 4'b0001;

// total offset frac + 4g, in spacings with MCH_FRAC_FRAC fraction bits, against +-34
localparam integer MCH_IOFF_TOTAL_W = MCH_FRAC_W + 5;
localparam integer MCH_IOFF_G_SHIFT = MCH_FRAC_FRAC + 2;
localparam integer MCH_IOFF_RANGE_STEPS = 34;
localparam integer MCH_IOFF_RANGE_LIMIT = MCH_IOFF_RANGE_STEPS * (1 << MCH_FRAC_FRAC);
localparam signed [MCH_IOFF_TOTAL_W-1:0] MCH_IOFF_OFFSET_HIGH = MCH_IOFF_RANGE_LIMIT[MCH_IOFF_TOTAL_W-1:0];
localparam signed [MCH_IOFF_TOTAL_W-1:0] MCH_IOFF_OFFSET_LOW = -MCH_IOFF_OFFSET_HIGH;
localparam [MCH_GRID_W-1:0] MCH_IOFF_GRID_FULL = 10'd1023;
