// Descriptor checks, window opening time and lead, in six pipeline stages from the captured
// fields. Every 64-bit sum and compare is split into 32-bit halves over two stages, and the
// pass-overlap product uses a registered 8 x 13 multiply. Only one descriptor is in the pipeline
// at a time.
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
    arm_done_lead,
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
  output wire [MCH_ARM_LEAD_W-1:0] arm_done_lead;
  output wire [MCH_BIN_W:0] arm_win_n;
  output wire [MCH_BIN_W:0] arm_win_sym;
  output wire [MCH_SYM_W:0] arm_win_len;

  localparam integer LEN_W = MCH_BIN_W + 1;
  localparam integer SUM_W = 16;
  localparam integer PROD_W = MCH_SPACING_W + LEN_W;
  localparam [31:0] WARMUP_EXTRA = MCH_WARMUP_EXTRA[31:0];
  localparam integer LEAD_SATURATE = MCH_WARMUP_EXTRA + (1 << MCH_ARM_LEAD_W);
  localparam [31:0] SATURATE_EXTRA = LEAD_SATURATE[31:0];

  // stage valids
  reg [MCH_ARM_LAT-1:0] stage_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= {MCH_ARM_LAT{1'b0}};
    end else begin
      stage_valid_q <= {stage_valid_q[MCH_ARM_LAT-2:0], arm_cap_valid};
    end
  end

  // stage 1: fields
  reg [MCH_NLOG2_W-1:0] nlog2_s1;
  reg [MCH_CP_W-1:0] cp_s1;
  reg [MCH_WIN_W-1:0] win_s1;
  reg [MCH_PAIRS_W-1:0] pairs_s1;
  reg [MCH_SPACING_W-1:0] spacing_s1;
  reg [MCH_CHAINS-1:0] chains_s1;
  reg [MCH_SYM_W-1:0] ndata_s1;
  reg [MCH_USED_W-1:0] used_s1;
  reg [MCH_DESC_PSPACE_W-1:0] pspace_s1;
  reg [MCH_DESC_PPERIOD_W-1:0] pperiod_s1;
  reg [MCH_TIME_W-1:0] start_s1;
  reg [MCH_SPAN_FIELD_W-1:0] span_s1;
  reg [MCH_TIME_W-1:0] now_s1;

  always @(posedge clk) begin
    if (arm_cap_valid) begin
      nlog2_s1 <= arm_cap_desc[MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W];
      cp_s1 <= arm_cap_desc[MCH_DESC_CP_LSB+:MCH_CP_W];
      win_s1 <= arm_cap_desc[MCH_DESC_WIN_LSB+:MCH_WIN_W];
      pairs_s1 <= arm_cap_desc[MCH_DESC_PAIRS_LSB+:MCH_PAIRS_W];
      spacing_s1 <= arm_cap_desc[MCH_DESC_SPACING_LSB+:MCH_SPACING_W];
      chains_s1 <= arm_cap_desc[MCH_DESC_CHAINS_LSB+:MCH_CHAINS];
      ndata_s1 <= arm_cap_desc[MCH_DESC_NDATA_LSB+:MCH_SYM_W];
      used_s1 <= arm_cap_desc[MCH_DESC_USED_LSB+:MCH_USED_W];
      pspace_s1 <= arm_cap_desc[MCH_DESC_PSPACE_LSB+:MCH_DESC_PSPACE_W];
      pperiod_s1 <= arm_cap_desc[MCH_DESC_PPERIOD_LSB+:MCH_DESC_PPERIOD_W];
      start_s1 <= arm_cap_desc[MCH_DESC_START_LSB+:MCH_TIME_W];
      span_s1 <= arm_cap_span;
      now_s1 <= arm_cap_now;
    end
  end

  // stage 2: sizes and range rules
  wire nlog2_ok = (nlog2_s1 >= MCH_NLOG2_MIN[MCH_NLOG2_W-1:0]) & (nlog2_s1 <= MCH_NLOG2_MAX[MCH_NLOG2_W-1:0]);
  wire [LEN_W-1:0] n_val = nlog2_ok ? ({{(LEN_W - 1) {1'b0}}, 1'b1} << nlog2_s1) : {LEN_W{1'b0}};
  wire [LEN_W-1:0] n_quarter = {2'b00, n_val[LEN_W-1:2]};
  reg [MCH_CP_W-1:0] cp_low;

  always @(*) begin
    case (nlog2_s1)
      4'd8: cp_low = MCH_CP_LOW_256[MCH_CP_W-1:0];
      4'd9: cp_low = MCH_CP_LOW_512[MCH_CP_W-1:0];
      4'd10: cp_low = MCH_CP_LOW_1024[MCH_CP_W-1:0];
      4'd11: cp_low = MCH_CP_LOW_2048[MCH_CP_W-1:0];
      default: cp_low = MCH_CP_LOW_4096[MCH_CP_W-1:0];
    endcase
  end

  wire cp_ok = (cp_s1[2:0] == 3'd0) & (cp_s1 >= cp_low) & ({2'b00, cp_s1} <= n_quarter);
  wire win_ok = (win_s1 != {MCH_WIN_W{1'b0}}) & (win_s1 <= MCH_WIN_MAX[MCH_WIN_W-1:0]);
  wire pairs_ok = (pairs_s1 != {MCH_PAIRS_W{1'b0}}) & (pairs_s1 <= MCH_PAIRS_MAX[MCH_PAIRS_W-1:0]);
  wire spacing_ok = (pairs_s1 <= 3'd1) | (spacing_s1 >= 8'd2);
  wire chains_ok = (chains_s1 != {MCH_CHAINS{1'b0}});
  wire ndata_ok = (ndata_s1 != {MCH_SYM_W{1'b0}});
  wire used_ok = ~used_s1[0] & (used_s1 >= MCH_USED_MIN[MCH_USED_W-1:0])
      & ({1'b0, used_s1} <= n_val - 13'd2);
  wire pilot_ok = (pspace_s1 >= MCH_DESC_PSPACE_MIN[MCH_DESC_PSPACE_W-1:0])
      & (pspace_s1 <= MCH_DESC_PSPACE_MAX[MCH_DESC_PSPACE_W-1:0])
      & (pperiod_s1 >= MCH_DESC_PPERIOD_MIN[MCH_DESC_PPERIOD_W-1:0])
      & (pperiod_s1 <= MCH_DESC_PPERIOD_MAX[MCH_DESC_PPERIOD_W-1:0]);

  reg range_ok_s2;
  reg [LEN_W-1:0] n_s2;
  reg [LEN_W-1:0] sym_s2;
  reg [LEN_W-1:0] span_def_s2;
  reg [MCH_SYM_W:0] len_s2;

  always @(posedge clk) begin
    range_ok_s2 <= nlog2_ok & cp_ok & win_ok & pairs_ok & spacing_ok & chains_ok & ndata_ok & used_ok
        & pilot_ok;
    n_s2 <= n_val;
    sym_s2 <= n_val + {2'b00, cp_s1};
    span_def_s2 <= {1'b0, n_val[LEN_W-1:1]} + {2'b00, cp_s1};
    len_s2 <= {1'b0, ndata_s1} + 1'b1;
  end

  // stage 3: effective span, low halves, multiply inputs
  wire span_default = (span_s1 == {MCH_SPAN_FIELD_W{1'b0}}) | ({1'b0, span_s1} > span_def_s2);

  reg [LEN_W-1:0] span_s3;
  reg [32:0] warm_lo_s3;
  reg [32:0] saturate_lo_s3;
  reg [32:0] end_lo_s3;
  reg [MCH_SPACING_W-1:0] mul_a_s3;
  reg [LEN_W-1:0] mul_b_s3;

  always @(posedge clk) begin
    span_s3 <= span_default ? span_def_s2 : {1'b0, span_s1};
    warm_lo_s3 <= {1'b0, now_s1[31:0]} + {20'd0, sym_s2} + {1'b0, WARMUP_EXTRA};
    saturate_lo_s3 <= {1'b0, now_s1[31:0]} + {20'd0, sym_s2} + {1'b0, SATURATE_EXTRA};
    end_lo_s3 <= {1'b0, start_s1[31:0]} + {21'd0, win_s1};
    mul_a_s3 <= spacing_s1;
    mul_b_s3 <= sym_s2;
  end

  // stage 4: product, high halves, pass sum, lead bits
  reg [PROD_W-1:0] prod_s4;
  reg [31:0] warm_hi_s4;
  reg [31:0] end_hi_s4;
  reg [SUM_W-1:0] pass_need_s4;
  reg [31:0] saturate_hi_s4;
  reg [MCH_ARM_LEAD_W-1:0] lead_s4;

  always @(posedge clk) begin
    prod_s4 <= mul_a_s3 * mul_b_s3;
    warm_hi_s4 <= now_s1[63:32] + {31'd0, warm_lo_s3[32]};
    end_hi_s4 <= start_s1[63:32] + {31'd0, end_lo_s3[32]};
    pass_need_s4 <= {4'd0, win_s1} + {2'd0, span_s3, 1'b0};
    saturate_hi_s4 <= now_s1[63:32] + {31'd0, saturate_lo_s3[32]};
    lead_s4 <= start_s1[MCH_ARM_LEAD_W-1:0] - warm_lo_s3[MCH_ARM_LEAD_W-1:0];
  end

  // stage 5: compares on halves
  reg rules_ok_s5;
  reg late_lo_s5;
  reg late_hi_gt_s5;
  reg late_hi_eq_s5;
  reg gone_lo_s5;
  reg gone_hi_gt_s5;
  reg gone_hi_eq_s5;
  reg saturate_lo_s5;
  reg saturate_hi_gt_s5;
  reg saturate_hi_eq_s5;

  always @(posedge clk) begin
    rules_ok_s5 <= range_ok_s2 & ((pairs_s1 <= 3'd1) | ({{(PROD_W - SUM_W) {1'b0}}, pass_need_s4} <= prod_s4));
    late_lo_s5 <= warm_lo_s3[31:0] > start_s1[31:0];
    late_hi_gt_s5 <= warm_hi_s4 > start_s1[63:32];
    late_hi_eq_s5 <= warm_hi_s4 == start_s1[63:32];
    gone_lo_s5 <= warm_lo_s3[31:0] >= end_lo_s3[31:0];
    gone_hi_gt_s5 <= warm_hi_s4 > end_hi_s4;
    gone_hi_eq_s5 <= warm_hi_s4 == end_hi_s4;
    saturate_lo_s5 <= saturate_lo_s3[31:0] > start_s1[31:0];
    saturate_hi_gt_s5 <= saturate_hi_s4 > start_s1[63:32];
    saturate_hi_eq_s5 <= saturate_hi_s4 == start_s1[63:32];
  end

  // stage 6: outcome
  wire late = late_hi_gt_s5 | (late_hi_eq_s5 & late_lo_s5);
  wire gone = late & (gone_hi_gt_s5 | (gone_hi_eq_s5 & gone_lo_s5));

  // The lead fits its width when start lies below T + warm-up + 4,096, which is compared like the
  // late flag, so no 64-bit difference is formed. Its low bits are the difference's low bits.
  wire lead_fits = saturate_hi_gt_s5 | (saturate_hi_eq_s5 & saturate_lo_s5);

  reg legal_s6;
  reg fire_s6;
  reg late_s6;
  reg [MCH_TIME_W-1:0] open_s6;
  reg [MCH_ARM_LEAD_W-1:0] lead_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      legal_s6 <= 1'b0;
      fire_s6  <= 1'b0;
      late_s6  <= 1'b0;
    end else begin
      legal_s6 <= stage_valid_q[MCH_ARM_LAT-2] & rules_ok_s5;
      fire_s6  <= stage_valid_q[MCH_ARM_LAT-2] & rules_ok_s5 & ~gone;
      late_s6  <= late;
    end
  end

  always @(posedge clk) begin
    open_s6 <= late ? {warm_hi_s4, warm_lo_s3[31:0]} : start_s1;
    if (late) begin
      lead_s6 <= {MCH_ARM_LEAD_W{1'b0}};
    end else if (lead_fits) begin
      lead_s6 <= lead_s4;
    end else begin
      lead_s6 <= {MCH_ARM_LEAD_W{1'b1}};
    end
  end

  assign arm_done_valid = stage_valid_q[MCH_ARM_LAT-1];
  assign arm_done_legal = legal_s6;
  assign arm_done_fire = fire_s6;
  assign arm_done_late = late_s6;
  assign arm_done_open = open_s6;
  assign arm_done_lead = lead_s6;
  assign arm_win_n = n_s2;
  assign arm_win_sym = sym_s2;
  assign arm_win_len = len_s2;

endmodule
