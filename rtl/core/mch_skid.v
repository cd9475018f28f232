// Skid stage of two entries between units: the input ready and the output valid come
// straight from registers, so neither side's handshake logic reaches the other in one cycle.
module mch_skid (
    clk,
    rst_n,
    skid_in_valid,
    skid_in_ready,
    skid_in_data,
    skid_out_valid,
    skid_out_ready,
    skid_out_data
);

  parameter integer WIDTH = 8;

  input wire clk;
  input wire rst_n;
  input wire skid_in_valid;
  output wire skid_in_ready;
  input wire [WIDTH-1:0] skid_in_data;
  output wire skid_out_valid;
  input wire skid_out_ready;
  output wire [WIDTH-1:0] skid_out_data;

  reg out_valid_q;
  reg spare_valid_q;
  reg [WIDTH-1:0] out_data_q;
  reg [WIDTH-1:0] spare_data_q;
  wire in_take;
  wire out_free;

  // the spare entry is empty whenever a beat may enter
  assign skid_in_ready = rst_n & ~spare_valid_q;
  assign skid_out_valid = out_valid_q;
  assign skid_out_data = out_data_q;
  assign in_take = skid_in_valid & skid_in_ready;
  assign out_free = ~out_valid_q | skid_out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q   <= spare_valid_q | in_take;
      spare_valid_q <= 1'b0;
    end else if (in_take) begin
      spare_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (out_free) begin
      out_data_q <= spare_valid_q ? spare_data_q : skid_in_data;
    end
    if (!out_free && in_take) begin
      spare_data_q <= skid_in_data;
    end
  end

endmodule
