// Descriptor checks and window opening time, computed in a five-stage pipeline after capture.
// Every 64-bit sum and compare is split into 32-bit halves over two stages, and the pass-overlap
// product uses a registered 8 x 13 multiply. Only one descriptor is in the pipeline at a time.
// No backlog check is made, because no legal descriptor can exceed the buffer's budget.
module mch_ctrl_arm (
    clk,
    rst_n,
    arm_cap_valid,
    arm_cap_desc,
    arm_cap_span,
    arm_cap_now,
    arm_done_valid,
    arm_done_legal,
    arm_done_fire,
    arm_done_late,
    arm_done_open,
    arm_win_n,
    arm_win_sym,
    arm_win_len
);

  `include "mch_all.vh"
  `include "mch_ctrl.vh"

  input wire clk;
  input wire rst_n;
  input wire arm_cap_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the checked fields are taken; the record keeps the whole beat.
  input wire [MCH_DESC_W-1:0] arm_cap_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MCH_SPAN_FIELD_W-1:0] arm_cap_span;
  input wire [MCH_TIME_W-1:0] arm_cap_now;
  output wire arm_done_valid;
  output wire arm_done_legal;
  output wire arm_done_fire;
  output wire arm_done_late;
  output wire [MCH_TIME_W-1:0] arm_done_open;
  output wire [MCH_BIN_W:0] arm_win_n;
  output wire [MCH_BIN_W:0] arm_win_sym;
  output wire [MCH_SYM_W:0] arm_win_len;

  localparam integer LEN_W = MCH_BIN_W + 1;
  localparam integer SUM_W = 16;
  localparam integer PROD_W = MCH_SPACING_W + LEN_W;
  localparam [31:0] WARMUP_EXTRA = MCH_WARMUP_EXTRA[31:0];

  // stage valids
  reg [MCH_ARM_LAT-1:0] stage_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= {MCH_ARM_LAT{1'b0}};
    end else begin
      stage_valid <= {stage_valid[MCH_ARM_LAT-2:0], arm_cap_valid};
    end
  end

  // stage 0: fields
  reg [MCH_NLOG2_W-1:0] s0_nlog2;
  reg [MCH_CP_W-1:0] s0_cp;
  reg [MCH_WIN_W-1:0] s0_win;
  reg [MCH_PAIRS_W-1:0] s0_pairs;
  reg [MCH_SPACING_W-1:0] s0_spacing;
  reg [MCH_CHAINS-1:0] s0_chains;
  reg [MCH_SYM_W-1:0] s0_ndata;
  reg [MCH_USED_W-1:0] s0_used;
  reg [MCH_DESC_PSPACE_W-1:0] s0_pspace;
  reg [MCH_DESC_PPERIOD_W-1:0] s0_pperiod;
  reg [MCH_TIME_W-1:0] s0_start;
  reg [MCH_SPAN_FIELD_W-1:0] s0_span;
  reg [MCH_TIME_W-1:0] s0_now;

  always @(posedge clk) begin
    if (arm_cap_valid) begin
      s0_nlog2 <= arm_cap_desc[MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W];
      s0_cp <= arm_cap_desc[MCH_DESC_CP_LSB+:MCH_CP_W];
      s0_win <= arm_cap_desc[MCH_DESC_WIN_LSB+:MCH_WIN_W];
      s0_pairs <= arm_cap_desc[MCH_DESC_PAIRS_LSB+:MCH_PAIRS_W];
      s0_spacing <= arm_cap_desc[MCH_DESC_SPACING_LSB+:MCH_SPACING_W];
      s0_chains <= arm_cap_desc[MCH_DESC_CHAINS_LSB+:MCH_CHAINS];
      s0_ndata <= arm_cap_desc[MCH_DESC_NDATA_LSB+:MCH_SYM_W];
      s0_used <= arm_cap_desc[MCH_DESC_USED_LSB+:MCH_USED_W];
      s0_pspace <= arm_cap_desc[MCH_DESC_PSPACE_LSB+:MCH_DESC_PSPACE_W];
      s0_pperiod <= arm_cap_desc[MCH_DESC_PPERIOD_LSB+:MCH_DESC_PPERIOD_W];
      s0_start <= arm_cap_desc[MCH_DESC_START_LSB+:MCH_TIME_W];
      s0_span <= arm_cap_span;
      s0_now <= arm_cap_now;
    end
  end

  // stage 1: sizes and range rules
  wire nlog2_ok = (s0_nlog2 >= MCH_NLOG2_MIN[MCH_NLOG2_W-1:0]) & (s0_nlog2 <= MCH_NLOG2_MAX[MCH_NLOG2_W-1:0]);
  wire [LEN_W-1:0] s0_n = nlog2_ok ? ({{(LEN_W - 1) {1'b0}}, 1'b1} << s0_nlog2) : {LEN_W{1'b0}};
  wire [LEN_W-1:0] s0_quarter = {2'b00, s0_n[LEN_W-1:2]};
  reg [MCH_CP_W-1:0] s0_cp_low;

  always @(*) begin
    case (s0_nlog2)
      4'd8: s0_cp_low = MCH_CP_LOW_256[MCH_CP_W-1:0];
      4'd9: s0_cp_low = MCH_CP_LOW_512[MCH_CP_W-1:0];
      4'd10: s0_cp_low = MCH_CP_LOW_1024[MCH_CP_W-1:0];
      4'd11: s0_cp_low = MCH_CP_LOW_2048[MCH_CP_W-1:0];
      default: s0_cp_low = MCH_CP_LOW_4096[MCH_CP_W-1:0];
    endcase
  end

  wire cp_ok = (s0_cp[2:0] == 3'd0) & (s0_cp >= s0_cp_low) & ({2'b00, s0_cp} <= s0_quarter);
  wire win_ok = (s0_win != {MCH_WIN_W{1'b0}}) & (s0_win <= MCH_WIN_MAX[MCH_WIN_W-1:0]);
  wire pairs_ok = (s0_pairs != {MCH_PAIRS_W{1'b0}}) & (s0_pairs <= MCH_PAIRS_MAX[MCH_PAIRS_W-1:0]);
  wire spacing_ok = (s0_pairs <= 3'd1) | (s0_spacing >= 8'd2);
  wire chains_ok = (s0_chains != {MCH_CHAINS{1'b0}});
  wire ndata_ok = (s0_ndata != {MCH_SYM_W{1'b0}});
  wire used_ok = ~s0_used[0] & (s0_used >= MCH_USED_MIN[MCH_USED_W-1:0])
      & ({1'b0, s0_used} <= s0_n - 13'd2);
  wire pilot_ok = (s0_pspace >= MCH_DESC_PSPACE_MIN[MCH_DESC_PSPACE_W-1:0])
      & (s0_pspace <= MCH_DESC_PSPACE_MAX[MCH_DESC_PSPACE_W-1:0])
      & (s0_pperiod >= MCH_DESC_PPERIOD_MIN[MCH_DESC_PPERIOD_W-1:0])
      & (s0_pperiod <= MCH_DESC_PPERIOD_MAX[MCH_DESC_PPERIOD_W-1:0]);

  reg s1_range_ok;
  reg [LEN_W-1:0] s1_n;
  reg [LEN_W-1:0] s1_sym;
  reg [LEN_W-1:0] s1_span_def;
  reg [MCH_SYM_W:0] s1_len;

  always @(posedge clk) begin
    s1_range_ok <= nlog2_ok & cp_ok & win_ok & pairs_ok & spacing_ok & chains_ok & ndata_ok & used_ok
        & pilot_ok;
    s1_n <= s0_n;
    s1_sym <= s0_n + {2'b00, s0_cp};
    s1_span_def <= {1'b0, s0_n[LEN_W-1:1]} + {2'b00, s0_cp};
    s1_len <= {1'b0, s0_ndata} + 1'b1;
  end

  // stage 2: effective span, low halves, multiply inputs
  wire span_default = (s0_span == {MCH_SPAN_FIELD_W{1'b0}}) | ({1'b0, s0_span} > s1_span_def);

  reg [LEN_W-1:0] s2_span;
  reg [32:0] s2_warm_lo;
  reg [32:0] s2_end_lo;
  reg [MCH_SPACING_W-1:0] s2_mul_a;
  reg [LEN_W-1:0] s2_mul_b;

  always @(posedge clk) begin
    s2_span <= span_default ? s1_span_def : {1'b0, s0_span};
    s2_warm_lo <= {1'b0, s0_now[31:0]} + {20'd0, s1_sym} + {1'b0, WARMUP_EXTRA};
    s2_end_lo <= {1'b0, s0_start[31:0]} + {21'd0, s0_win};
    s2_mul_a <= s0_spacing;
    s2_mul_b <= s1_sym;
  end

  // stage 3: product, high halves, budget sums
  reg [PROD_W-1:0] s3_prod;
  reg [31:0] s3_warm_hi;
  reg [31:0] s3_end_hi;
  reg [SUM_W-1:0] s3_pass_need;

  always @(posedge clk) begin
    s3_prod <= s2_mul_a * s2_mul_b;
    s3_warm_hi <= s0_now[63:32] + {31'd0, s2_warm_lo[32]};
    s3_end_hi <= s0_start[63:32] + {31'd0, s2_end_lo[32]};
    s3_pass_need <= {4'd0, s0_win} + {2'd0, s2_span, 1'b0};
  end

  // stage 4: compares on halves
  reg s4_rules_ok;
  reg s4_late_lo;
  reg s4_late_hi_gt;
  reg s4_late_hi_eq;
  reg s4_gone_lo;
  reg s4_gone_hi_gt;
  reg s4_gone_hi_eq;

  always @(posedge clk) begin
    s4_rules_ok <= s1_range_ok & ((s0_pairs <= 3'd1) | ({{(PROD_W - SUM_W) {1'b0}}, s3_pass_need} <= s3_prod));
    s4_late_lo <= s2_warm_lo[31:0] > s0_start[31:0];
    s4_late_hi_gt <= s3_warm_hi > s0_start[63:32];
    s4_late_hi_eq <= s3_warm_hi == s0_start[63:32];
    s4_gone_lo <= s2_warm_lo[31:0] >= s2_end_lo[31:0];
    s4_gone_hi_gt <= s3_warm_hi > s3_end_hi;
    s4_gone_hi_eq <= s3_warm_hi == s3_end_hi;
  end

  // stage 5: outcome
  wire late = s4_late_hi_gt | (s4_late_hi_eq & s4_late_lo);
  wire gone = late & (s4_gone_hi_gt | (s4_gone_hi_eq & s4_gone_lo));

  reg s5_legal;
  reg s5_fire;
  reg s5_late;
  reg [MCH_TIME_W-1:0] s5_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_legal <= 1'b0;
      s5_fire  <= 1'b0;
      s5_late  <= 1'b0;
    end else begin
      s5_legal <= stage_valid[MCH_ARM_LAT-2] & s4_rules_ok;
      s5_fire  <= stage_valid[MCH_ARM_LAT-2] & s4_rules_ok & ~gone;
      s5_late  <= late;
    end
  end

  always @(posedge clk) begin
    s5_open <= late ? {s3_warm_hi, s2_warm_lo[31:0]} : s0_start;
  end

  assign arm_done_valid = stage_valid[MCH_ARM_LAT-1];
  assign arm_done_legal = s5_legal;
  assign arm_done_fire = s5_fire;
  assign arm_done_late = s5_late;
  assign arm_done_open = s5_open;
  assign arm_win_n = s1_n;
  assign arm_win_sym = s1_sym;
  assign arm_win_len = s1_len;

endmodule
