// Range of the channel estimator's tap-power sum for the prover, bound into mch_chest with the setup
// unit in place. The sum Q = 4 S^2 + 2 (c1^2 + c2^2 + c3^2) of 12-bit taps stays at or below
// 176,160,768, so bit 28 of the 29-bit accumulator is never set.
module mch_formal_chest_setup_props #(
    parameter integer TSUM_W = 14,
    parameter integer Q_W = 29
) (
    input wire clk,
    input wire rst_n,
    input wire full_first,
    input wire full_last,
    input wire start,
    input wire kick,
    input wire stored,
    input wire [2:0] state,
    input wire [4:0] step,
    input wire signed [TSUM_W-1:0] square_op,
    input wire [1:0] square_sel,
    input wire [2*TSUM_W-1:0] square,
    input wire square_four,
    input wire [1:0] square_valid,
    input wire [Q_W-1:0] q_acc
);

  localparam [2:0] StTaps = 3'd1;
  localparam [2:0] StDone = 3'd4;

  // largest terms: 4 (3 * 2048)^2 for the sum, 2 * 2048^2 for each tap
  localparam [31:0] SumSquareMax = 32'd37748736;
  localparam [31:0] TapSquareMax = 32'd4194304;
  localparam [31:0] SumTermMax = 32'd150994944;
  localparam [31:0] TapTermMax = 32'd8388608;
  localparam [31:0] QMax = SumTermMax + 3 * TapTermMax;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  function [31:0] term_max;
    input sum_term;
    begin
      term_max = sum_term ? SumTermMax : TapTermMax;
    end
  endfunction

  // what the accumulator can still gain before its next clear
  reg [31:0] to_come;

  always @(*) begin
    to_come = 32'd0;
    if (square_valid[1]) begin
      to_come = to_come + term_max(square_four);
    end
    if (square_valid[0]) begin
      to_come = to_come + term_max(square_sel == 2'd0);
    end
    if (state == StTaps) begin
      case (step)
        5'd0: to_come = to_come + QMax;
        5'd1: to_come = to_come + 3 * TapTermMax;
        5'd2: to_come = to_come + 2 * TapTermMax;
        5'd3: to_come = to_come + TapTermMax;
        default: ;
      endcase
    end
  end

  // A FULL window has at least 256 beats, so a good beat is never both its first and its last.
  // The simulation checker asserts this rule.
  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
    assume (!(full_first && full_last));
  end

  always @(*) begin
    if (rst_n && !init_q) begin
      assert (!q_acc[Q_W-1]);
      assert ({3'b000, q_acc} + to_come <= QMax);

      // strengthening invariants
      assert (!(start && stored));
      assert (!kick || state == StDone);
      assert (state != StTaps || step <= 5'd7);
      assert (!square_valid[0] || (state == StTaps && step >= 5'd1 && step <= 5'd4));
      assert (!square_valid[1] || (state == StTaps && step >= 5'd2 && step <= 5'd5));
      assert (square_op >= -6144 && square_op <= 6144);
      assert (square_sel == 2'd0 || (square_op >= -2048 && square_op <= 2048));
      assert ({4'b0000, square} <= (square_four ? SumSquareMax : TapSquareMax));
    end
  end

endmodule
