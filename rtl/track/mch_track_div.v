// Sequential restoring division of the constant 2^DIVIDEND_LOG2 by a per-symbol word, one
// quotient bit per cycle. It runs once per data symbol, well inside the symbol.
module mch_track_div (
    clk,
    rst_n,
    div_start,
    div_divisor,
    div_busy,
    div_quotient
);

  parameter integer DIVIDEND_LOG2 = 21;
  parameter integer DIVISOR_W = 13;
  parameter integer QUOTIENT_W = 17;

  input wire clk;
  input wire rst_n;
  input wire div_start;
  input wire [DIVISOR_W-1:0] div_divisor;
  output wire div_busy;
  output wire [QUOTIENT_W-1:0] div_quotient;

  localparam integer STEPS = DIVIDEND_LOG2 + 1;
  localparam integer COUNT_W = 6;

  reg [COUNT_W-1:0] step_count;
  // the remainder stays below the divisor, and the quotient's top bits are zero for legal words
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DIVISOR_W:0] remainder;
  reg [STEPS-1:0] quotient_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DIVISOR_W-1:0] divisor_q;
  wire [DIVISOR_W:0] trial;
  wire dividend_bit;

  // the dividend is a single one at the top, so its bits arrive as 1 then zeros
  assign dividend_bit = (step_count == STEPS[COUNT_W-1:0]);
  assign trial = {remainder[DIVISOR_W-1:0], dividend_bit} - {1'b0, divisor_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_count <= {COUNT_W{1'b0}};
      remainder  <= {(DIVISOR_W + 1) {1'b0}};
      divisor_q  <= {DIVISOR_W{1'b0}};
      quotient_q <= {STEPS{1'b0}};
    end else if (div_start) begin
      step_count <= STEPS[COUNT_W-1:0];
      remainder  <= {(DIVISOR_W + 1) {1'b0}};
      divisor_q  <= div_divisor;
      quotient_q <= {STEPS{1'b0}};
    end else if (step_count != {COUNT_W{1'b0}}) begin
      step_count <= step_count - 1'b1;
      if (!trial[DIVISOR_W]) begin
        remainder  <= trial;
        quotient_q <= {quotient_q[STEPS-2:0], 1'b1};
      end else begin
        remainder  <= {remainder[DIVISOR_W-1:0], dividend_bit};
        quotient_q <= {quotient_q[STEPS-2:0], 1'b0};
      end
    end
  end

  assign div_busy = (step_count != {COUNT_W{1'b0}});
  assign div_quotient = quotient_q[QUOTIENT_W-1:0];

endmodule
