// Reorder buffer block ownership, record order and output FIFO bound for the prover, bound into
// mch_reorder
module mch_formal_reorder_props #(
    parameter integer BLOCKS = 48,
    parameter integer BLOCK_W = 6,
    parameter integer REC_AW = 6,
    parameter integer FIFO_AW = 3,
    parameter integer FIFO_DEPTH = 8,
    parameter integer PIPE = 4
) (
    input wire clk,
    input wire rst_n,
    input wire write_en,
    input wire [BLOCK_W-1:0] write_block,
    input wire walk_en,
    input wire [BLOCK_W-1:0] walk_block,
    input wire out_en,
    input wire [BLOCK_W-1:0] out_block,
    input wire [BLOCK_W:0] free_blocks,
    input wire [REC_AW:0] wr_rec,
    input wire [REC_AW:0] done_rec,
    input wire [REC_AW:0] walk_rec,
    input wire [REC_AW:0] out_rec,
    input wire [REC_AW:0] free_rec,
    input wire [PIPE-1:1] out_valid_s,
    input wire out_push,
    input wire [FIFO_AW:0] fifo_wr_q,
    input wire [FIFO_AW:0] fifo_rd_q,
    input wire [FIFO_AW:0] fifo_used_q
);

  reg init_q = 1'b1;
  integer i;
  reg [FIFO_AW:0] in_pipe;
  wire [REC_AW:0] recs_done = wr_rec - done_rec;
  wire [REC_AW:0] recs_walk = wr_rec - walk_rec;
  wire [REC_AW:0] recs_out = wr_rec - out_rec;
  wire [REC_AW:0] recs_free = wr_rec - free_rec;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    in_pipe = {{FIFO_AW{1'b0}}, out_push};
    for (i = 1; i < PIPE; i = i + 1) begin
      in_pipe = in_pipe + {{FIFO_AW{1'b0}}, out_valid_s[i]};
    end
  end

  wire [FIFO_AW:0] fifo_fill = fifo_wr_q - fifo_rd_q;

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      // the writer, the walk and the output pass never meet on a block
      assert (!(write_en && walk_en && write_block == walk_block));
      assert (!(write_en && out_en && write_block == out_block));
      assert (!(walk_en && out_en && walk_block == out_block));
      assert (!write_en || write_block < BLOCKS);
      assert (!walk_en || walk_block < BLOCKS);
      assert (!out_en || out_block < BLOCKS);
      assert (free_blocks <= BLOCKS);

      // records are completed, walked, started and retired in order
      assert (recs_done <= recs_walk);
      assert (recs_walk <= recs_out);
      assert (recs_out <= recs_free);
      assert (recs_free <= (1 << REC_AW));

      // every read in flight has its FIFO entry reserved
      assert (fifo_used_q == fifo_fill + in_pipe);
      assert (fifo_used_q <= FIFO_DEPTH);
    end
  end

endmodule
