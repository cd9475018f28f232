// Small flop FIFO with a combinational head and a fill level
module mch_ctrl_fifo (
    clk,
    rst_n,
    fifo_push,
    fifo_push_data,
    fifo_pop,
    fifo_head,
    fifo_empty,
    fifo_full,
    fifo_level
);

  parameter integer WIDTH = 8;
  parameter integer DEPTH = 8;
  parameter integer AW = 3;

  input wire clk;
  input wire rst_n;
  input wire fifo_push;
  input wire [WIDTH-1:0] fifo_push_data;
  input wire fifo_pop;
  output wire [WIDTH-1:0] fifo_head;
  output wire fifo_empty;
  output wire fifo_full;
  output wire [AW:0] fifo_level;

  localparam [AW:0] DEPTH_COUNT = DEPTH[AW:0];
  localparam [AW-1:0] LAST_INDEX = DEPTH_COUNT[AW-1:0] - 1'b1;

  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];
  reg [AW-1:0] wr_ptr_q;
  reg [AW-1:0] rd_ptr_q;
  reg [AW:0] level_q;

  wire do_push = fifo_push & (level_q != DEPTH_COUNT);
  wire do_pop = fifo_pop & (level_q != {(AW + 1) {1'b0}});

  // storage
  always @(posedge clk) begin
    if (do_push) begin
      fifo_mem[wr_ptr_q] <= fifo_push_data;
    end
  end

  // pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {AW{1'b0}};
      rd_ptr_q <= {AW{1'b0}};
      level_q  <= {(AW + 1) {1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= (wr_ptr_q == LAST_INDEX) ? {AW{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST_INDEX) ? {AW{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (do_push & ~do_pop) begin
        level_q <= level_q + 1'b1;
      end else if (do_pop & ~do_push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // The read pointer never passes the last entry. Below a power of two the
  // read is guarded anyway, so that the index is provably inside the array.
  generate
    if (DEPTH < (1 << AW)) begin : g_guard
      assign fifo_head = (rd_ptr_q > LAST_INDEX) ? {WIDTH{1'b0}} : fifo_mem[rd_ptr_q];
    end else begin : g_full
      assign fifo_head = fifo_mem[rd_ptr_q];
    end
  endgenerate

  assign fifo_empty = (level_q == {(AW + 1) {1'b0}});
  assign fifo_full  = (level_q == DEPTH_COUNT);
  assign fifo_level = level_q;

endmodule
