// Reorder buffer: block ownership, output FIFO accounting, symbol order and bins
module mch_formal_reorder_chk #(
    parameter integer BLOCKS = 48,
    parameter integer BLOCK_W = 6,
    parameter integer FIFO_AW = 3,
    parameter integer FIFO_DEPTH = 8,
    parameter integer PIPE = 4,
    parameter integer TAG_W = 40,
    parameter integer BIN_W = 12,
    parameter integer KIND_LSB = 4,
    parameter integer KIND_W = 2,
    parameter logic [1:0] KIND_DATA = 2'd2,
    parameter integer LAST_BIT = 18,
    parameter integer BAD_BIT = 19,
    parameter integer NLOG2_LSB = 36,
    parameter integer NLOG2_W = 4,
    parameter integer NLOG2_MIN = 8,
    parameter integer NLOG2_MAX = 12
) (
    input logic clk,
    input logic rst_n,
    input logic reo_in_take,
    input logic reo_in_first,
    input logic [TAG_W-1:0] reo_in_tag,
    input logic reo_out_valid,
    input logic reo_out_ready,
    input logic [BIN_W-1:0] reo_out_bin,
    input logic reo_out_first,
    input logic reo_out_last,
    input logic [TAG_W-1:0] reo_out_tag,
    input logic write_en,
    input logic [BLOCK_W-1:0] write_block,
    input logic walk_en,
    input logic [BLOCK_W-1:0] walk_block,
    input logic out_en,
    input logic [BLOCK_W-1:0] out_block,
    input logic [PIPE-1:1] out_valid_s,
    input logic out_push,
    input logic [FIFO_AW:0] fifo_wr_q,
    input logic [FIFO_AW:0] fifo_rd_q,
    input logic [FIFO_AW:0] fifo_used_q
);

  localparam integer SYMS = 128;

  function automatic logic [BIN_W-1:0] last_bin(input logic [NLOG2_W-1:0] nlog2);
    int size_log2;
    size_log2 = (nlog2 < NLOG2_MIN) ? NLOG2_MIN : (nlog2 > NLOG2_MAX) ? NLOG2_MAX : nlog2;
    return BIN_W'((1 << size_log2) - 1);
  endfunction

  // symbols in flight, in entry order
  logic [TAG_W-1:0] sym_model_q[SYMS];
  logic [6:0] sym_in_q;
  logic [6:0] sym_out_q;
  logic [BIN_W-1:0] out_bin_q;
  wire in_data = reo_in_tag[KIND_LSB+:KIND_W] == KIND_DATA;
  wire sym_enter = reo_in_take && reo_in_first && in_data;
  wire out_take = reo_out_valid && reo_out_ready;
  wire out_bad = reo_out_tag[BAD_BIT];
  wire [TAG_W-1:0] expected_tag = sym_model_q[sym_out_q] | (TAG_W'(out_bad) << LAST_BIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_in_q  <= '0;
      sym_out_q <= '0;
      out_bin_q <= '0;
    end else begin
      sym_in_q <= sym_in_q + 7'(sym_enter);
      if (out_take) begin
        out_bin_q <= reo_out_last ? '0 : out_bin_q + 1'b1;
        sym_out_q <= sym_out_q + 7'(reo_out_last);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && sym_enter) begin
      sym_model_q[sym_in_q] <= reo_in_tag;
    end
  end

  wire [FIFO_AW:0] fifo_fill = fifo_wr_q - fifo_rd_q;
  logic [FIFO_AW:0] in_pipe;

  always_comb begin
    in_pipe = (FIFO_AW + 1)'(out_push);
    for (int i = 1; i < PIPE; i++) begin
      in_pipe += (FIFO_AW + 1)'(out_valid_s[i]);
    end
  end

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // reset
  assert property (@(posedge clk) !rst_n && reset_applied |-> !reo_out_valid);

  // block ownership: the writer, the walk and the output pass never meet on a block
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_en && walk_en && write_block == walk_block));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_en && out_en && write_block == out_block));
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_en && out_en && walk_block == out_block));

  // output FIFO: every read in flight has its entry reserved
  assert property (@(posedge clk) disable iff (!rst_n) fifo_used_q == fifo_fill + in_pipe);
  assert property (@(posedge clk) disable iff (!rst_n) fifo_used_q <= FIFO_DEPTH);

  // output order
  assert property (@(posedge clk) disable iff (!rst_n)
      reo_out_valid |-> sym_out_q != sym_in_q && reo_out_tag == expected_tag);
  assert property (@(posedge clk) disable iff (!rst_n) reo_out_valid |-> reo_out_bin == out_bin_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      reo_out_valid |-> reo_out_first == (out_bin_q == '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      reo_out_valid |-> reo_out_last ==
      (out_bad || out_bin_q == last_bin(reo_out_tag[NLOG2_LSB+:NLOG2_W])));

endmodule
