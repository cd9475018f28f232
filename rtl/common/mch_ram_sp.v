// Single-port RAM wrapper with a registered read port (read latency MCH_RAM_LAT = 2).
// With MCH_ASAP7_MACROS defined, an array over 4,096 bits is tiled from the PDK's
// single-port macros: 2,048 x 39 for deep arrays, 256 x 32 otherwise, and 256 x 256
// when WIDE is set. Without it, and for small arrays, the behavioural array is used.
// A write returns no read data, and the last word read stays on ram_rdata until the
// next read.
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
  parameter integer WIDE = 0;

  input wire clk;
  input wire ram_en;
  input wire ram_we;
  input wire [AW-1:0] ram_addr;
  input wire [WIDTH-1:0] ram_wdata;
  output wire [WIDTH-1:0] ram_rdata;

  reg [WIDTH-1:0] ram_rdata_s2;

  assign ram_rdata = ram_rdata_s2;

`ifdef MCH_ASAP7_MACROS
  localparam integer UseMacros = (DEPTH * WIDTH > 4096) ? 1 : 0;
`else
  localparam integer UseMacros = 0;
`endif

  generate
    if (UseMacros != 0) begin : g_macro
      localparam integer TileDepth = (WIDE == 0 && DEPTH > 256) ? 2048 : 256;
      localparam integer TileWidth = (WIDE != 0) ? 256 : (DEPTH > 256) ? 39 : 32;
      localparam integer TileAw = (WIDE == 0 && DEPTH > 256) ? 11 : 8;
      localparam integer Rows = (DEPTH + TileDepth - 1) / TileDepth;
      localparam integer Cols = (WIDTH + TileWidth - 1) / TileWidth;
      localparam integer RowW = (Rows > 1) ? $clog2(Rows) : 1;
      localparam integer PadW = Cols * TileWidth;
      localparam integer RowsPad = (Rows > 1) ? (1 << RowW) : 1;

      wire [PadW-1:0] wdata_pad;
      wire [RowsPad*PadW-1:0] rdata_rows;
      wire [TileAw-1:0] tile_addr;
      wire [RowW-1:0] row_sel;
      reg read_s1;

      assign wdata_pad = {{(PadW - WIDTH) {1'b0}}, ram_wdata};

      // tile address and row select
      if (Rows > 1) begin : g_rows
        assign tile_addr = ram_addr[TileAw-1:0];
        assign row_sel   = ram_addr[AW-1:TileAw];
      end else begin : g_one_row
        assign tile_addr = {{(TileAw - AW) {1'b0}}, ram_addr};
        assign row_sel   = 1'b0;
      end

      always @(posedge clk) begin
        read_s1 <= ram_en && !ram_we;
      end

      genvar row;
      genvar col;
      for (row = 0; row < Rows; row = row + 1) begin : g_row
        for (col = 0; col < Cols; col = col + 1) begin : g_col
          wire tile_ce;

          assign tile_ce = ram_en && (row_sel == row);

          if (WIDE != 0) begin : g_wide
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(ram_we),
                .addr_in(tile_addr),
                .wd_in(wdata_pad[col*TileWidth+:TileWidth]),
                .rd_out(rdata_rows[row*PadW+col*TileWidth+:TileWidth])
            );
          end else if (DEPTH > 256) begin : g_deep
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(ram_we),
                .addr_in(tile_addr),
                .wd_in(wdata_pad[col*TileWidth+:TileWidth]),
                .rd_out(rdata_rows[row*PadW+col*TileWidth+:TileWidth])
            );
          end else begin : g_shallow
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(ram_we),
                .addr_in(tile_addr),
                .wd_in(wdata_pad[col*TileWidth+:TileWidth]),
                .rd_out(rdata_rows[row*PadW+col*TileWidth+:TileWidth])
            );
          end
        end
      end

      // rows past the last macro read as zero, so every row select stays in range
      if (RowsPad > Rows) begin : g_pad_rows
        assign rdata_rows[RowsPad*PadW-1:Rows*PadW] = {((RowsPad - Rows) * PadW) {1'b0}};
      end

      // output register, loaded only after a read because an idle macro drives no data
      if (Rows > 1) begin : g_row_read
        reg [RowW-1:0] row_sel_s1;

        always @(posedge clk) begin
          if (ram_en && !ram_we) begin
            row_sel_s1 <= row_sel;
          end
        end

        always @(posedge clk) begin
          if (read_s1) begin
            ram_rdata_s2 <= rdata_rows[row_sel_s1*PadW+:WIDTH];
          end
        end
      end else begin : g_one_row_read
        always @(posedge clk) begin
          if (read_s1) begin
            ram_rdata_s2 <= rdata_rows[WIDTH-1:0];
          end
        end
      end
    end else begin : g_array
      reg [WIDTH-1:0] mem_array[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_s1;
      wire [WIDTH-1:0] read_word;

      // An address past the last word reads as zero. The guard sits in the read itself, where
      // synthesis can see it, because a DEPTH below 2^AW leaves addresses outside the array.
      if (DEPTH < (1 << AW)) begin : g_guard
        localparam integer LastWord = DEPTH - 1;
        localparam [AW-1:0] LAST_WORD = LastWord[AW-1:0];

        assign read_word = (ram_addr > LAST_WORD) ? {WIDTH{1'b0}} : mem_array[ram_addr];
      end else begin : g_full
        assign read_word = mem_array[ram_addr];
      end

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            mem_array[ram_addr] <= ram_wdata;
          end else begin
            ram_rdata_s1 <= read_word;
          end
        end
      end

      // output register
      always @(posedge clk) begin
        ram_rdata_s2 <= ram_rdata_s1;
      end
    end
  endgenerate

endmodule
