// Picks the scaled metric of LLR position pick_index: I axis bits first, then Q axis bits.
module mch_eqdm_pick (
    pick_mod,
    pick_index,
    pick_metrics,
    pick_metric,
    pick_used
);

  `include "mch_all.vh"
  `include "mch_eqdm.vh"

  parameter integer WIDTH = 34;

  input wire [1:0] pick_mod;
  input wire [2:0] pick_index;
  input wire [2*4*WIDTH-1:0] pick_metrics;
  output reg [WIDTH-1:0] pick_metric;
  output reg pick_used;

  wire [2:0] axis_bits;
  wire [1:0] q_position;
  wire [2:0] q_slot;

  assign axis_bits = {1'b0, pick_mod} + 3'd1;
  assign q_position = pick_index[1:0] - axis_bits[1:0];
  assign q_slot = {1'b1, q_position};

  always @(*) begin
    if (pick_index < axis_bits) begin
      pick_metric = pick_metrics[pick_index[1:0]*WIDTH+:WIDTH];
      pick_used   = 1'b1;
    end else if ({1'b0, pick_index} < {axis_bits, 1'b0}) begin
      pick_metric = pick_metrics[q_slot*WIDTH+:WIDTH];
      pick_used   = 1'b1;
    end else begin
      pick_metric = {WIDTH{1'b0}};
      pick_used   = 1'b0;
    end
  end

endmodule
