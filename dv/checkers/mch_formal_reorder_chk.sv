// Reorder buffer: bank ownership, output FIFO bound, symbol order and bins
module mch_formal_reorder_chk #(
    parameter integer BANKS = 3,
    parameter integer BANK_W = 2,
    parameter integer FIFO_AW = 3,
    parameter integer FIFO_DEPTH = 8,
    parameter integer RD_LAT = 3,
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
    input logic reo_in_ready,
    input logic reo_in_first,
    input logic [TAG_W-1:0] reo_in_tag,
    input logic reo_out_valid,
    input logic reo_out_ready,
    input logic [BIN_W-1:0] reo_out_bin,
    input logic reo_out_first,
    input logic reo_out_last,
    input logic [TAG_W-1:0] reo_out_tag,
    input logic [2*BANKS-1:0] bank_state,
    input logic wr_open,
    input logic [BANK_W-1:0] wr_bank_q,
    input logic wr_store_q,
    input logic [BANK_W-1:0] wr_slot_q,
    input logic rd_issue,
    input logic rd_bad_q,
    input logic rd_start,
    input logic [BANK_W-1:0] rd_bank_q,
    input logic [RD_LAT-1:0] pipe_valid_q,
    input logic [FIFO_AW:0] fifo_wr_q,
    input logic [FIFO_AW:0] fifo_rd_q,
    input logic [FIFO_AW:0] fifo_used_q
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] WRITING = 2'd1;
  localparam logic [1:0] FULL = 2'd2;
  localparam integer SYMS = 32;

  function automatic logic [BIN_W-1:0] last_bin(input logic [NLOG2_W-1:0] nlog2);
    int size_log2;
    size_log2 = (nlog2 < NLOG2_MIN) ? NLOG2_MIN : (nlog2 > NLOG2_MAX) ? NLOG2_MAX : nlog2;
    return BIN_W'((1 << size_log2) - 1);
  endfunction

  // symbols in flight, in entry order
  logic [TAG_W-1:0] sym_model_q[SYMS];
  logic [4:0] sym_in_q;
  logic [4:0] sym_out_q;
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
      sym_in_q <= sym_in_q + 5'(sym_enter);
      if (out_take) begin
        out_bin_q <= reo_out_last ? '0 : out_bin_q + 1'b1;
        sym_out_q <= sym_out_q + 5'(reo_out_last);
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
    in_pipe = '0;
    for (int i = 0; i < RD_LAT; i++) begin
      in_pipe += (FIFO_AW + 1)'(pipe_valid_q[i]);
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

  // bank ownership: written only while WRITING, read only when FULL
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_store_q && wr_slot_q == b |-> bank_state[2*b+:2] == WRITING);
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_issue && !rd_bad_q && rd_bank_q == b |-> bank_state[2*b+:2] == FULL);
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_open && wr_bank_q == b |-> bank_state[2*b+:2] == FREE);
    assert property (@(posedge clk) disable iff (!rst_n) bank_state[2*b+:2] != 2'd3);
  end
  assert property (@(posedge clk) disable iff (!rst_n) rd_start |-> bank_state[2*rd_bank_q+:2] == FULL);

  // output FIFO: every read in flight has its entry reserved
  assert property (@(posedge clk) disable iff (!rst_n) fifo_used_q == fifo_fill + in_pipe);
  assert property (@(posedge clk) disable iff (!rst_n) fifo_used_q <= FIFO_DEPTH);

  // output order
  assert property (@(posedge clk) disable iff (!rst_n)
      reo_out_valid |-> sym_out_q != sym_in_q && reo_out_tag == expected_tag);
  assert property (@(posedge clk) disable iff (!rst_n) reo_out_valid |-> reo_out_bin == out_bin_q);
  assert property (@(posedge clk) disable iff (!rst_n) reo_out_valid |-> reo_out_first == (out_bin_q == '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      reo_out_valid |-> reo_out_last == (out_bad || out_bin_q == last_bin(reo_out_tag[NLOG2_LSB+:NLOG2_W])));

endmodule
