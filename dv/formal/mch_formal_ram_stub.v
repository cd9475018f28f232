// Empty RAM wrappers: their read data is left undriven, so the prover treats it as free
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

endmodule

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

endmodule
