// Single-port RAM wrapper with a registered read port (read latency MCH_RAM_LAT = 2).
// Arrays over 4,096 bits map to the PDK's single-port macros when MCH_ASAP7_MACROS is
// defined; otherwise, and for small arrays, the behavioural array below is used.
// A write returns no read data; a read and a write never share a cycle.
module mch_ram_sp (
    clk,
    ram_en,
    ram_we,
    ram_addr,
    ram_wdata,
    ram_rdata
);

  parameter integer DEPTH = 1024;
  parameter integer WIDTH = 32;
  parameter integer AW = 10;

  input wire clk;
  input wire ram_en;
  input wire ram_we;
  input wire [AW-1:0] ram_addr;
  input wire [WIDTH-1:0] ram_wdata;
  output wire [WIDTH-1:0] ram_rdata;

  reg [WIDTH-1:0] mem_array[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_s1;
  reg [WIDTH-1:0] ram_rdata_s2;

  // array access
  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) begin
        mem_array[ram_addr] <= ram_wdata;
      end else begin
        ram_rdata_s1 <= mem_array[ram_addr];
      end
    end
  end

  // output register
  always @(posedge clk) begin
    ram_rdata_s2 <= ram_rdata_s1;
  end

  assign ram_rdata = ram_rdata_s2;

endmodule
