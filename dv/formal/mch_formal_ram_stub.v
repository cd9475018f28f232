// Empty RAM wrappers: their read data is left undriven, so the prover treats it as free. The
// single-port wrapper keeps the low 16 bits of each word when it has at most 8 words, which at the
// proofs' slot counts are only the controller's record RAMs, so the report's tag follows the
// descriptor while the rest of the record stays free.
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
  // macro tiling, unused here
  parameter integer WIDE = 0;

  input wire clk;
  input wire ram_en;
  input wire ram_we;
  input wire [AW-1:0] ram_addr;
  input wire [WIDTH-1:0] ram_wdata;
  output wire [WIDTH-1:0] ram_rdata;

  generate
    if (DEPTH <= 8) begin : g_small
      localparam integer KeepW = (WIDTH < 16) ? WIDTH : 16;

      reg [KeepW-1:0] mem_array[0:DEPTH-1];
      reg [KeepW-1:0] rdata_s1;
      reg [KeepW-1:0] rdata_s2;

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            mem_array[ram_addr] <= ram_wdata[KeepW-1:0];
          end else begin
            rdata_s1 <= mem_array[ram_addr];
          end
        end
        rdata_s2 <= rdata_s1;
      end

      assign ram_rdata[KeepW-1:0] = rdata_s2;
    end
  endgenerate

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
