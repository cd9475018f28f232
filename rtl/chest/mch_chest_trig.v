// Cos and sin of 2*pi*e/4096 from the first-octant table, two cycles after the
// angle is presented.
module mch_chest_trig (
    clk,
    trig_angle,
    trig_cos,
    trig_sin
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  input wire clk;
  input wire [11:0] trig_angle;
  output reg signed [MCH_CHEST_TRIG_W-1:0] trig_cos;
  output reg signed [MCH_CHEST_TRIG_W-1:0] trig_sin;

  reg [11:0] angle_q;
  wire [1:0] quadrant = angle_q[11:10];
  wire [9:0] residue = angle_q[9:0];
  wire upper = (residue > 10'd512);
  wire [9:0] mirror = ~residue + 1'b1;
  wire [9:0] rom_index = upper ? mirror : residue;
  wire [16:0] rom_cos;
  wire [16:0] rom_sin;

  mch_trig_rom u_rom (
      .rom_addr(rom_index),
      .rom_cos (rom_cos),
      .rom_sin (rom_sin)
  );

  // octant and quadrant symmetry
  wire signed [MCH_CHEST_TRIG_W-1:0] oct_c = upper ? {1'b0, rom_sin} : {1'b0, rom_cos};
  wire signed [MCH_CHEST_TRIG_W-1:0] oct_t = upper ? {1'b0, rom_cos} : {1'b0, rom_sin};

  always @(posedge clk) begin
    angle_q <= trig_angle;
    case (quadrant)
      2'd0: begin
        trig_cos <= oct_c;
        trig_sin <= oct_t;
      end
      2'd1: begin
        trig_cos <= -oct_t;
        trig_sin <= oct_c;
      end
      2'd2: begin
        trig_cos <= -oct_c;
        trig_sin <= -oct_t;
      end
      default: begin
        trig_cos <= oct_t;
        trig_sin <= -oct_c;
      end
    endcase
  end

endmodule
