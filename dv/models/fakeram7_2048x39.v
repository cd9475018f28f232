// Pessimistic simulation model of the PDK's 2048 x 39 single-port macro: one cycle read, no write mask
module fakeram7_2048x39 (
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
  input wire [10:0] addr_in;
  input wire [38:0] wd_in;
  output reg [38:0] rd_out;

  reg [38:0] mem_array[0:2047];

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
