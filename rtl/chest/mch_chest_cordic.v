// Fine timing from the summed adjacent-bin product: normalise, take its angle by a
// vectoring CORDIC (one iteration a cycle), scale to samples, refer it to the
// middle of the CP and compare the rounded correction with the threshold. The
// angle itself goes to the smoother's tap rotation.
module mch_chest_cordic (
    clk,
    rst_n,
    cordic_start,
    cordic_re,
    cordic_im,
    cordic_nlog2,
    cordic_cp,
    cordic_thresh,
    cordic_done,
    cordic_angle,
    cordic_fine,
    cordic_shift,
    cordic_delta
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  input wire clk;
  input wire rst_n;
  input wire cordic_start;
  input signed [MCH_CHEST_T_W-1:0] cordic_re;
  input signed [MCH_CHEST_T_W-1:0] cordic_im;
  input wire [MCH_NLOG2_W-1:0] cordic_nlog2;
  input wire [MCH_CP_W-1:0] cordic_cp;
  input wire [MCH_BIN_W-1:0] cordic_thresh;
  output reg cordic_done;
  output reg [MCH_CHEST_ANGLE_W-1:0] cordic_angle;
  output reg [MCH_FINE_W-1:0] cordic_fine;
  output reg cordic_shift;
  output reg [MCH_SHIFT_W-1:0] cordic_delta;

  localparam integer XY_W = 20;
  localparam integer ANG_W = 18;
  localparam integer TAU_W = 26;
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_ABS = 4'd1;
  localparam [3:0] ST_LEN = 4'd2;
  localparam [3:0] ST_SHIFT = 4'd3;
  localparam [3:0] ST_NORM = 4'd4;
  localparam [3:0] ST_ROT = 4'd5;
  localparam [3:0] ST_SCALE = 4'd6;
  localparam [3:0] ST_OUT = 4'd7;
  localparam [3:0] ST_FIN = 4'd8;
  localparam [3:0] STEP_LAST = 4'd13;
  localparam signed [ANG_W-1:0] HALF_TURN = -18'sd32768;
  localparam signed [TAU_W-1:0] FINE_MAX = 26'sd32767;
  localparam signed [TAU_W-1:0] FINE_MIN = -26'sd32768;

  // arctangent table in 2^-16 cycles
  function [ANG_W-1:0] atan_step;
    input [3:0] index;
    begin
      case (index)
        4'd0: atan_step = 18'd8192;
        4'd1: atan_step = 18'd4836;
        4'd2: atan_step = 18'd2555;
        4'd3: atan_step = 18'd1297;
        4'd4: atan_step = 18'd651;
        4'd5: atan_step = 18'd326;
        4'd6: atan_step = 18'd163;
        4'd7: atan_step = 18'd81;
        4'd8: atan_step = 18'd41;
        4'd9: atan_step = 18'd20;
        4'd10: atan_step = 18'd10;
        4'd11: atan_step = 18'd5;
        4'd12: atan_step = 18'd3;
        default: atan_step = 18'd1;
      endcase
    end
  endfunction

  reg [3:0] state_q;
  reg [5:0] shift_q;
  reg signed [XY_W-1:0] x0_q;
  reg signed [XY_W-1:0] y0_q;
  reg [3:0] step_q;
  reg signed [MCH_CHEST_T_W-1:0] t_re_q;
  reg signed [MCH_CHEST_T_W-1:0] t_im_q;
  reg [MCH_CHEST_T_W-1:0] mag_q;
  reg signed [XY_W-1:0] x_q;
  reg signed [XY_W-1:0] y_q;
  reg signed [ANG_W-1:0] ang_q;
  reg zero_q;
  reg signed [TAU_W-1:0] fine_q;

  // magnitude bound
  wire [MCH_CHEST_T_W-1:0] abs_re = t_re_q[MCH_CHEST_T_W-1] ? (~t_re_q + 1'b1) : t_re_q;
  wire [MCH_CHEST_T_W-1:0] abs_im = t_im_q[MCH_CHEST_T_W-1] ? (~t_im_q + 1'b1) : t_im_q;

  // bit length of the magnitude
  reg [5:0] bit_len;
  integer b;

  always @(*) begin
    bit_len = 6'd0;
    for (b = 0; b < MCH_CHEST_T_W; b = b + 1) begin
      if (mag_q[b]) begin
        bit_len = b[5:0] + 6'd1;
      end
    end
  end

  wire [5:0] norm_shift = (bit_len > 6'd15) ? (bit_len - 6'd15) : 6'd0;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MCH_CHEST_T_W-1:0] x_norm = t_re_q >>> shift_q;
  wire signed [MCH_CHEST_T_W-1:0] y_norm = t_im_q >>> shift_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [XY_W-1:0] x_start = x_norm[XY_W-1:0];
  wire signed [XY_W-1:0] y_start = y_norm[XY_W-1:0];

  // one iteration
  wire signed [XY_W-1:0] x_shift = x_q >>> step_q;
  wire signed [XY_W-1:0] y_shift = y_q >>> step_q;
  wire signed [ANG_W-1:0] ang_step = atan_step(step_q);

  // samples with 8 fraction bits
  wire signed [ANG_W-1:0] lead = -{{(ANG_W - 16) {ang_q[15]}}, ang_q[15:0]};
  wire [3:0] tau_shift = cordic_nlog2 - 4'd8;
  wire signed [TAU_W-1:0] tau = {{(TAU_W - ANG_W) {ang_q[ANG_W-1]}}, ang_q} <<< tau_shift;
  // the middle of the CP, 128 CP in samples with 8 fraction bits
  wire signed [TAU_W-1:0] back = {{(TAU_W - MCH_CP_W - 7) {1'b0}}, cordic_cp, 7'd0};
  wire signed [TAU_W-1:0] fine_full = tau - back;
  wire signed [MCH_FINE_W-1:0] fine_sat = (fine_full > FINE_MAX) ? 16'sh7FFF :
      (fine_full < FINE_MIN) ? 16'sh8000 : fine_full[MCH_FINE_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MCH_FINE_W:0] fine_rnd = {fine_q[MCH_FINE_W-1], fine_q[MCH_FINE_W-1:0]} + 17'sd128;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [8:0] round_val = fine_rnd[MCH_FINE_W:8];
  wire [8:0] round_abs = round_val[8] ? (~round_val + 1'b1) : round_val;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      step_q <= 4'd0;
      t_re_q <= {MCH_CHEST_T_W{1'b0}};
      t_im_q <= {MCH_CHEST_T_W{1'b0}};
      mag_q <= {MCH_CHEST_T_W{1'b0}};
      x_q <= {XY_W{1'b0}};
      y_q <= {XY_W{1'b0}};
      ang_q <= {ANG_W{1'b0}};
      zero_q <= 1'b0;
      shift_q <= 6'd0;
      x0_q <= {XY_W{1'b0}};
      y0_q <= {XY_W{1'b0}};
      fine_q <= {TAU_W{1'b0}};
      cordic_done <= 1'b0;
      cordic_angle <= {MCH_CHEST_ANGLE_W{1'b0}};
      cordic_fine <= {MCH_FINE_W{1'b0}};
      cordic_shift <= 1'b0;
      cordic_delta <= {MCH_SHIFT_W{1'b0}};
    end else begin
      cordic_done <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (cordic_start) begin
            t_re_q  <= cordic_re;
            t_im_q  <= cordic_im;
            state_q <= ST_ABS;
          end
        end
        ST_ABS: begin
          mag_q   <= (abs_re > abs_im) ? abs_re : abs_im;
          state_q <= ST_LEN;
        end
        ST_LEN: begin
          zero_q  <= (bit_len == 6'd0);
          shift_q <= norm_shift;
          state_q <= ST_SHIFT;
        end
        ST_SHIFT: begin
          x0_q <= x_start;
          y0_q <= y_start;
          state_q <= ST_NORM;
        end
        ST_NORM: begin
          if (x0_q < 0) begin
            x_q   <= -x0_q;
            y_q   <= -y0_q;
            ang_q <= HALF_TURN;
          end else begin
            x_q   <= x0_q;
            y_q   <= y0_q;
            ang_q <= {ANG_W{1'b0}};
          end
          step_q  <= 4'd0;
          state_q <= ST_ROT;
        end
        ST_ROT: begin
          if (y_q >= 0) begin
            x_q   <= x_q + y_shift;
            y_q   <= y_q - x_shift;
            ang_q <= ang_q + ang_step;
          end else begin
            x_q   <= x_q - y_shift;
            y_q   <= y_q + x_shift;
            ang_q <= ang_q - ang_step;
          end
          step_q <= step_q + 4'd1;
          if (step_q == STEP_LAST) begin
            state_q <= ST_SCALE;
          end
        end
        ST_SCALE: begin
          // The phase falls across the band for an early window, so the lead is minus the
          // wrapped angle. It takes the 17th bit when the angle is a half turn.
          ang_q <= zero_q ? {ANG_W{1'b0}} : lead;
          cordic_angle <= zero_q ? {MCH_CHEST_ANGLE_W{1'b0}} : ang_q[MCH_CHEST_ANGLE_W-1:0];
          state_q <= ST_OUT;
        end
        ST_OUT: begin
          fine_q  <= {{(TAU_W - MCH_FINE_W) {fine_sat[MCH_FINE_W-1]}}, fine_sat};
          state_q <= ST_FIN;
        end
        default: begin
          cordic_fine <= fine_q[MCH_FINE_W-1:0];
          cordic_shift <= ({3'b000, round_abs} > cordic_thresh);
          cordic_delta <= {{(MCH_SHIFT_W - 9) {round_val[8]}}, round_val};
          cordic_done <= 1'b1;
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
