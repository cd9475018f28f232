// Cosine and sine of a 10-bit phase index from the quarter-wave table, two register stages.
module mch_track_sincos (
    clk,
    sc_advance,
    sc_index,
    sc_cos,
    sc_sin
);

  `include "mch_all.vh"
  `include "mch_track.vh"

  input wire clk;
  input wire sc_advance;
  input wire [MCH_TRK_IDX_W-1:0] sc_index;
  output reg [MCH_TRK_TRIG_W-1:0] sc_cos;
  output reg [MCH_TRK_TRIG_W-1:0] sc_sin;

  localparam [MCH_TRK_SINE_AW-1:0] QUARTER = 9'd256;

  wire [MCH_TRK_SINE_AW-1:0] near_index;
  wire [MCH_TRK_SINE_AW-1:0] far_index;
  wire [MCH_TRK_SINE_W-1:0] near_value;
  wire [MCH_TRK_SINE_W-1:0] far_value;
  reg [MCH_TRK_TRIG_W-1:0] near_s1;
  reg [MCH_TRK_TRIG_W-1:0] far_s1;
  reg [1:0] quadrant_s1;

  assign near_index = {1'b0, sc_index[7:0]};
  assign far_index  = QUARTER - {1'b0, sc_index[7:0]};

  mch_track_sine u_near (
      .sine_index(near_index),
      .sine_value(near_value)
  );

  mch_track_sine u_far (
      .sine_index(far_index),
      .sine_value(far_value)
  );

  always @(posedge clk) begin
    if (sc_advance) begin
      near_s1 <= {1'b0, near_value};
      far_s1 <= {1'b0, far_value};
      quadrant_s1 <= sc_index[9:8];
      case (quadrant_s1)
        2'd0: begin
          sc_sin <= near_s1;
          sc_cos <= far_s1;
        end
        2'd1: begin
          sc_sin <= far_s1;
          sc_cos <= -near_s1;
        end
        2'd2: begin
          sc_sin <= -near_s1;
          sc_cos <= -far_s1;
        end
        default: begin
          sc_sin <= -far_s1;
          sc_cos <= near_s1;
        end
      endcase
    end
  end

endmodule
