// Small one-read-one-write register array (at most 4,096 bits), read latency MCH_RAM_LAT = 2.
// A read of the address written in the same cycle returns the old word.
module mch_ram_tp (
    clk,
    ram_we,
    ram_waddr,
    ram_wdata,
    ram_re,
    ram_raddr,
    ram_rdata
);

  parameter integer DEPTH = 64;
  parameter integer WIDTH = 32;
  parameter integer AW = 6;

  input wire clk;
  input wire ram_we;
  input wire [AW-1:0] ram_waddr;
  input wire [WIDTH-1:0] ram_wdata;
  input wire ram_re;
  input wire [AW-1:0] ram_raddr;
  output wire [WIDTH-1:0] ram_rdata;

  reg [WIDTH-1:0] mem_array[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_s1;
  reg [WIDTH-1:0] ram_rdata_s2;

  // write port
  always @(posedge clk) begin
    if (ram_we) begin
      mem_array[ram_waddr] <= ram_wdata;
    end
  end

  // read port
  always @(posedge clk) begin
    if (ram_re) begin
      ram_rdata_s1 <= mem_array[ram_raddr];
    end
    ram_rdata_s2 <= ram_rdata_s1;
  end

  assign ram_rdata = ram_rdata_s2;

endmodule
