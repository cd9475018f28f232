// Selects the metric of LLR position pick_index: the I axis bits first, then the Q axis bits.
module mch_eqdm_pick (
    pick_mod,
    pick_index,
    pick_metrics,
    pick_metric,
    pick_used
);

  `include "mch_all.vh"
  `include "mch_eqdm.vh"

  input wire [1:0] pick_mod;
  input wire [2:0] pick_index;
  input wire [2*4*MCH_EQ_U_W-1:0] pick_metrics;
  output reg [MCH_EQ_U_W-1:0] pick_metric;
  output reg pick_used;

  wire [2:0] axis_bits;
  wire [1:0] q_position;
  wire [2:0] q_slot;

  assign axis_bits = {1'b0, pick_mod} + 3'd1;
  assign q_position = pick_index[1:0] - axis_bits[1:0];
  assign q_slot = {1'b1, q_position};

  always @(*) begin
    if (pick_index < axis_bits) begin
      pick_metric = pick_metrics[pick_index[1:0]*MCH_EQ_U_W+:MCH_EQ_U_W];
      pick_used   = 1'b1;
    end else if ({1'b0, pick_index} < {axis_bits, 1'b0}) begin
      pick_metric = pick_metrics[q_slot*MCH_EQ_U_W+:MCH_EQ_U_W];
      pick_used   = 1'b1;
    end else begin
      pick_metric = {MCH_EQ_U_W{1'b0}};
      pick_used   = 1'b0;
    end
  end

endmodule
