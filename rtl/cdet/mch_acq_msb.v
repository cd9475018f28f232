// Index of the most significant set bit (zero for a zero value)
module mch_acq_msb (
    msb_value,
    msb_index
);

  parameter integer WIDTH = 38;
  parameter integer INDEX_W = 6;

  input wire [WIDTH-1:0] msb_value;
  output reg [INDEX_W-1:0] msb_index;

  integer position;

  always @(*) begin
    msb_index = {INDEX_W{1'b0}};
    for (position = 0; position < WIDTH; position = position + 1) begin
      if (msb_value[position]) begin
        msb_index = position[INDEX_W-1:0];
      end
    end
  end

endmodule
