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
localparam signed [MCH_FRAC_W+4:0] MCH_IOFF_OFFSET_HIGH = 21'sd278528;
localparam signed [MCH_FRAC_W+4:0] MCH_IOFF_OFFSET_LOW = -21'sd278528;
localparam [MCH_GRID_W-1:0] MCH_IOFF_GRID_FULL = 10'd1023;
