// Bound checker of the reorder buffer: handshakes, reset, block ownership, walk port, credits,
// output FIFO and output order
module mch_reorder_chk (
    clk,
    rst_n,
    reo_in_take,
    reo_in_ready,
    reo_in_first,
    reo_in_tag,
    reo_head_valid,
    reo_walk_valid,
    reo_walk_pop,
    reo_credit,
    reo_out_valid,
    reo_out_ready,
    reo_out_data,
    reo_out_bin,
    reo_out_first,
    reo_out_last,
    reo_out_tag,
    write_en,
    write_block,
    walk_en,
    walk_block,
    out_en,
    out_block,
    free_blocks,
    wr_rec,
    done_rec,
    walk_rec,
    out_rec,
    free_rec,
    credit,
    out_start,
    next_bad,
    fifo_used
);

  parameter int BLOCKS = 48;
  parameter int BLOCK_W = 6;
  parameter int REC_AW = 6;
  parameter int CREDIT_W = 7;

  `include "mch_all.vh"
  `include "mch_fft.vh"

  input logic clk;
  input logic rst_n;
  input logic reo_in_take;
  input logic reo_in_ready;
  input logic reo_in_first;
  input logic [MCH_TAG_W-1:0] reo_in_tag;
  input logic reo_head_valid;
  input logic reo_walk_valid;
  input logic reo_walk_pop;
  input logic reo_credit;
  input logic reo_out_valid;
  input logic reo_out_ready;
  input logic [MCH_CHAINS*MCH_CPLX_W-1:0] reo_out_data;
  input logic [MCH_BIN_W-1:0] reo_out_bin;
  input logic reo_out_first;
  input logic reo_out_last;
  input logic [MCH_TAG_W-1:0] reo_out_tag;
  input logic write_en;
  input logic [BLOCK_W-1:0] write_block;
  input logic walk_en;
  input logic [BLOCK_W-1:0] walk_block;
  input logic out_en;
  input logic [BLOCK_W-1:0] out_block;
  input logic [BLOCK_W:0] free_blocks;
  input logic [REC_AW:0] wr_rec;
  input logic [REC_AW:0] done_rec;
  input logic [REC_AW:0] walk_rec;
  input logic [REC_AW:0] out_rec;
  input logic [REC_AW:0] free_rec;
  input logic [CREDIT_W-1:0] credit;
  input logic out_start;
  input logic next_bad;
  input logic [MCH_REO_FIFO_AW:0] fifo_used;

  wire take = reo_out_valid & reo_out_ready;
  wire in_data = reo_in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA;

  // output sequence
  logic expect_first;
  logic [MCH_BIN_W-1:0] next_bin;
  logic [MCH_TAG_W-1:0] symbol_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_first <= 1'b1;
      next_bin <= '0;
      symbol_tag <= '0;
    end else if (take) begin
      expect_first <= reo_out_last;
      next_bin <= reo_out_bin + 1'b1;
      if (reo_out_first) symbol_tag <= reo_out_tag;
    end
  end

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !reo_in_ready && !reo_out_valid && !reo_head_valid);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      reo_out_valid && !reo_out_ready |=> reo_out_valid && $stable(reo_out_data) &&
      $stable(reo_out_bin) && $stable(reo_out_first) && $stable(reo_out_last) &&
      $stable(reo_out_tag));

  a_out_first :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> reo_out_first == expect_first);

  a_out_natural_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !reo_out_first |-> reo_out_bin == next_bin && reo_out_tag == symbol_tag);

  a_out_first_bin :
  assert property (@(posedge clk) disable iff (!rst_n) take && reo_out_first |-> reo_out_bin == 0);

  a_out_last_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && reo_out_last && !reo_out_tag[MCH_TAG_BAD_BIT] |->
      reo_out_bin == (1 << reo_out_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W]) - 1);

  a_terminator :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && reo_out_tag[MCH_TAG_BAD_BIT] |->
      reo_out_first && reo_out_last && reo_out_tag[MCH_TAG_LAST_BIT]);

  // only the first beat of a data window can be held
  a_ready_only_at_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !(in_data && reo_in_first) |-> reo_in_ready);

  // the three engines never meet on a block
  a_write_walk_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_en && walk_en && write_block == walk_block));

  a_write_out_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_en && out_en && write_block == out_block));

  a_walk_out_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walk_en && out_en && walk_block == out_block));

  a_blocks_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_blocks <= BLOCKS && (!write_en || write_block < BLOCKS) &&
      (!walk_en || walk_block < BLOCKS) && (!out_en || out_block < BLOCKS));

  // records: written, complete, walked, output and retired in order
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (REC_AW + 1)'(wr_rec - done_rec) <= (REC_AW + 1)'(wr_rec - walk_rec) &&
      (REC_AW + 1)'(wr_rec - walk_rec) <= (REC_AW + 1)'(wr_rec - out_rec) &&
      (REC_AW + 1)'(wr_rec - out_rec) <= (REC_AW + 1)'(wr_rec - free_rec) &&
      (REC_AW + 1)'(wr_rec - free_rec) <= (1 << REC_AW));

  // the walk port is used only on a complete record at the head
  a_walk_on_head :
  assert property (@(posedge clk) disable iff (!rst_n) reo_walk_valid || reo_walk_pop |-> reo_head_valid);

  a_head_complete :
  assert property (@(posedge clk) disable iff (!rst_n) reo_head_valid |-> walk_rec != done_rec);

  // a good symbol starts its output pass only on a credit
  a_credit_used :
  assert property (@(posedge clk) disable iff (!rst_n) out_start && !next_bad |-> credit != 0);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit <= CREDIT_W'((REC_AW + 1)'(walk_rec - out_rec)) + 1'b1);

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_used <= MCH_REO_FIFO_DEPTH);

  c_store_full :
  cover property (@(posedge clk) disable iff (!rst_n) in_data && reo_in_first && !reo_in_ready);

  c_walk_and_out :
  cover property (@(posedge clk) disable iff (!rst_n) walk_en && out_en && write_en);

endmodule
