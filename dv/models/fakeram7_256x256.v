// Pessimistic simulation model of the PDK's 256 x 256 single-port macro: one cycle read, no write mask
module fakeram7_256x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [7:0] addr_in;
  input wire [255:0] wd_in;
  output reg [255:0] rd_out;

  reg [255:0] mem_array[0:255];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_array[addr_in] <= wd_in;
      end
      rd_out <= mem_array[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
