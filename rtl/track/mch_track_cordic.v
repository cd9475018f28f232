// Angle of a 40-bit vector: normalisation to 17 bits, half-plane fold and a 14-step vectoring
// CORDIC with one step per stage. The angle is in 2^-16 cycles.
module mch_track_cordic (
    clk,
    rst_n,
    cor_in_valid,
    cor_in_x,
    cor_in_y,
    cor_out_valid,
    cor_out_angle
);

  `include "mch_all.vh"
  `include "mch_track.vh"

  input wire clk;
  input wire rst_n;
  input wire cor_in_valid;
  input wire [MCH_TRK_ACC_W-1:0] cor_in_x;
  input wire [MCH_TRK_ACC_W-1:0] cor_in_y;
  output wire cor_out_valid;
  output wire [MCH_TRK_ANG_W-1:0] cor_out_angle;

  localparam integer W = MCH_TRK_CORDIC_W;
  localparam integer LEN_W = 6;
  localparam integer STAGES = MCH_TRK_CORDIC_STEPS;

  // round(2^16 atan(2^-i) / (2 pi))
  function [MCH_TRK_ANG_W-1:0] atan_step;
    input integer step;
    begin
      case (step)
        0: atan_step = 16'd8192;
        1: atan_step = 16'd4836;
        2: atan_step = 16'd2555;
        3: atan_step = 16'd1297;
        4: atan_step = 16'd651;
        5: atan_step = 16'd326;
        6: atan_step = 16'd163;
        7: atan_step = 16'd81;
        8: atan_step = 16'd41;
        9: atan_step = 16'd20;
        10: atan_step = 16'd10;
        11: atan_step = 16'd5;
        12: atan_step = 16'd3;
        default: atan_step = 16'd1;
      endcase
    end
  endfunction

  function [LEN_W-1:0] bit_length;
    input [MCH_TRK_ACC_W-1:0] value;
    integer j;
    begin
      bit_length = {LEN_W{1'b0}};
      for (j = 0; j < MCH_TRK_ACC_W; j = j + 1) begin
        if (value[j]) begin
          bit_length = j[LEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // normalisation
  reg [MCH_TRK_ACC_W-1:0] abs_x_n1;
  reg [MCH_TRK_ACC_W-1:0] abs_y_n1;
  reg signed [MCH_TRK_ACC_W-1:0] x_n1;
  reg signed [MCH_TRK_ACC_W-1:0] y_n1;
  reg [LEN_W-1:0] shift_n2;
  reg signed [MCH_TRK_ACC_W-1:0] x_n2;
  reg signed [MCH_TRK_ACC_W-1:0] y_n2;
  reg signed [W-1:0] x_n3;
  reg signed [W-1:0] y_n3;
  wire [MCH_TRK_ACC_W-1:0] larger_n1;
  wire [LEN_W-1:0] length_n1;
  // the normalised parts fit 17 bits, so the bits above are copies of the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MCH_TRK_ACC_W-1:0] x_shifted;
  wire signed [MCH_TRK_ACC_W-1:0] y_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign larger_n1 = (abs_x_n1 > abs_y_n1) ? abs_x_n1 : abs_y_n1;
  assign length_n1 = bit_length(larger_n1);
  assign x_shifted = x_n2 >>> shift_n2;
  assign y_shifted = y_n2 >>> shift_n2;

  always @(posedge clk) begin
    abs_x_n1 <= cor_in_x[MCH_TRK_ACC_W-1] ? -cor_in_x : cor_in_x;
    abs_y_n1 <= cor_in_y[MCH_TRK_ACC_W-1] ? -cor_in_y : cor_in_y;
    x_n1 <= cor_in_x;
    y_n1 <= cor_in_y;
    shift_n2 <= (length_n1 > 6'd16) ? (length_n1 - 6'd16) : {LEN_W{1'b0}};
    x_n2 <= x_n1;
    y_n2 <= y_n1;
    x_n3 <= x_shifted[W-1:0];
    y_n3 <= y_shifted[W-1:0];
  end

  // half-plane fold and the steps
  reg signed [W-1:0] x_stage[0:STAGES];
  reg signed [W-1:0] y_stage[0:STAGES];
  reg [MCH_TRK_ANG_W-1:0] angle_stage[0:STAGES];

  always @(posedge clk) begin
    if (x_n3 < 0) begin
      x_stage[0] <= -x_n3;
      y_stage[0] <= -y_n3;
      angle_stage[0] <= 16'h8000;
    end else begin
      x_stage[0] <= x_n3;
      y_stage[0] <= y_n3;
      angle_stage[0] <= 16'h0000;
    end
  end

  genvar i;
  generate
    for (i = 0; i < STAGES; i = i + 1) begin : g_step
      always @(posedge clk) begin
        if (!y_stage[i][W-1]) begin
          x_stage[i+1] <= x_stage[i] + (y_stage[i] >>> i);
          y_stage[i+1] <= y_stage[i] - (x_stage[i] >>> i);
          angle_stage[i+1] <= angle_stage[i] + atan_step(i);
        end else begin
          x_stage[i+1] <= x_stage[i] - (y_stage[i] >>> i);
          y_stage[i+1] <= y_stage[i] + (x_stage[i] >>> i);
          angle_stage[i+1] <= angle_stage[i] - atan_step(i);
        end
      end
    end
  endgenerate

  // valid travels beside the data
  reg [MCH_TRK_CORDIC_LAT-1:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {MCH_TRK_CORDIC_LAT{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[MCH_TRK_CORDIC_LAT-2:0], cor_in_valid};
    end
  end

  assign cor_out_valid = valid_pipe[MCH_TRK_CORDIC_LAT-1];
  assign cor_out_angle = angle_stage[STAGES];

endmodule
