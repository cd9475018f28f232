// Pipelined CORDIC in vectoring mode: the angle of (x, y) in 2^-32 cycles, one iteration per
// stage. A vector in the left half-plane is negated first and starts at half a cycle.
module mch_frac_cordic (
    clk,
    rst_n,
    cordic_in_valid,
    cordic_in_x,
    cordic_in_y,
    cordic_out_valid,
    cordic_out_angle
);

  `include "mch_all.vh"
  `include "mch_acq.vh"

  localparam integer Stages = MCH_ACQ_CORDIC_ITER + 1;
  localparam integer DataW = MCH_ACQ_CORDIC_W;

  input wire clk;
  input wire rst_n;
  input wire cordic_in_valid;
  input wire [MCH_LAGACC_W-1:0] cordic_in_x;
  input wire [MCH_LAGACC_W-1:0] cordic_in_y;
  output wire cordic_out_valid;
  output wire [MCH_ACQ_ANGLE_W-1:0] cordic_out_angle;

  reg [Stages-1:0] valid_pipe;
  reg signed [DataW-1:0] x_pipe[0:Stages-1];
  reg signed [DataW-1:0] y_pipe[0:Stages-1];
  reg [MCH_ACQ_ANGLE_W-1:0] z_pipe[0:Stages-1];

  wire signed [DataW-1:0] x_in;
  wire signed [DataW-1:0] y_in;

  integer stage;

  assign x_in = {{(DataW - MCH_LAGACC_W) {cordic_in_x[MCH_LAGACC_W-1]}}, cordic_in_x};
  assign y_in = {{(DataW - MCH_LAGACC_W) {cordic_in_y[MCH_LAGACC_W-1]}}, cordic_in_y};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {Stages{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[Stages-2:0], cordic_in_valid};
    end
  end

  // pre-rotation into the right half-plane
  always @(posedge clk) begin
    if (x_in < 0) begin
      x_pipe[0] <= -x_in;
      y_pipe[0] <= -y_in;
      z_pipe[0] <= {1'b1, {(MCH_ACQ_ANGLE_W - 1) {1'b0}}};
    end else begin
      x_pipe[0] <= x_in;
      y_pipe[0] <= y_in;
      z_pipe[0] <= {MCH_ACQ_ANGLE_W{1'b0}};
    end
  end

  // iterations
  always @(posedge clk) begin
    for (stage = 1; stage < Stages; stage = stage + 1) begin
      if (y_pipe[stage-1] >= 0) begin
        x_pipe[stage] <= x_pipe[stage-1] + (y_pipe[stage-1] >>> (stage - 1));
        y_pipe[stage] <= y_pipe[stage-1] - (x_pipe[stage-1] >>> (stage - 1));
        z_pipe[stage] <= z_pipe[stage-1] + MCH_ACQ_ATAN_TABLE[(stage-1)*MCH_ACQ_ANGLE_W+:MCH_ACQ_ANGLE_W];
      end else begin
        x_pipe[stage] <= x_pipe[stage-1] - (y_pipe[stage-1] >>> (stage - 1));
        y_pipe[stage] <= y_pipe[stage-1] + (x_pipe[stage-1] >>> (stage - 1));
        z_pipe[stage] <= z_pipe[stage-1] - MCH_ACQ_ATAN_TABLE[(stage-1)*MCH_ACQ_ANGLE_W+:MCH_ACQ_ANGLE_W];
      end
    end
  end

  assign cordic_out_valid = valid_pipe[Stages-1];
  assign cordic_out_angle = z_pipe[Stages-1];

endmodule
