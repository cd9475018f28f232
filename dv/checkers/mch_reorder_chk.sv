// Bound checker of the reorder buffer: handshakes, reset, bank ownership, FIFO, output order
module mch_reorder_chk (
    clk,
    rst_n,
    reo_in_take,
    reo_in_ready,
    reo_in_first,
    reo_in_tag,
    reo_out_valid,
    reo_out_ready,
    reo_out_data,
    reo_out_bin,
    reo_out_first,
    reo_out_last,
    reo_out_tag,
    bank_state0,
    bank_state1,
    bank_state2,
    write_en,
    write_bank,
    read_en,
    read_issue,
    read_bank,
    fifo_used
);

  `include "mch_all.vh"
  `include "mch_fft.vh"

  input wire clk;
  input wire rst_n;
  input wire reo_in_take;
  input wire reo_in_ready;
  input wire reo_in_first;
  input wire [MCH_TAG_W-1:0] reo_in_tag;
  input wire reo_out_valid;
  input wire reo_out_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] reo_out_data;
  input wire [MCH_BIN_W-1:0] reo_out_bin;
  input wire reo_out_first;
  input wire reo_out_last;
  input wire [MCH_TAG_W-1:0] reo_out_tag;
  input wire [1:0] bank_state0;
  input wire [1:0] bank_state1;
  input wire [1:0] bank_state2;
  input wire write_en;
  input wire [MCH_REO_BANK_W-1:0] write_bank;
  input wire read_en;
  input wire read_issue;
  input wire [MCH_REO_BANK_W-1:0] read_bank;
  input wire [MCH_REO_FIFO_AW:0] fifo_used;

  wire take = reo_out_valid & reo_out_ready;
  wire in_data = reo_in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA;
  wire [1:0] write_state = (write_bank == 0) ? bank_state0 :
      (write_bank == 1) ? bank_state1 : bank_state2;
  wire [1:0] read_state = (read_bank == 0) ? bank_state0 :
      (read_bank == 1) ? bank_state1 : bank_state2;

  // output sequence
  reg expect_first;
  reg [MCH_BIN_W-1:0] next_bin;
  reg [MCH_TAG_W-1:0] symbol_tag;

  always @(posedge clk or negedge rst_n) begin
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
  assert property (@(posedge clk) !rst_n && reset_applied |-> !reo_in_take && !reo_out_valid);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    reo_out_valid && !reo_out_ready |=> reo_out_valid && $stable(
      reo_out_data
  ) && $stable(
      reo_out_bin
  ) && $stable(
      reo_out_first
  ) && $stable(
      reo_out_last
  ) && $stable(
      reo_out_tag
  ));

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

  // bank ownership: writes into the bank being written, reads from a full bank
  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) write_en |-> write_state == MCH_REO_WRITING);

  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> read_state == MCH_REO_FULL);

  a_single_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(write_en && read_en && write_bank == read_bank));

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_used <= MCH_REO_FIFO_DEPTH);

  a_states_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_state0 != 2'd3 && bank_state1 != 2'd3 && bank_state2 != 2'd3);

  c_all_banks_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    bank_state0 == MCH_REO_FULL && bank_state1 == MCH_REO_FULL && bank_state2 == MCH_REO_FULL);

  c_held_at_open :
  cover property (@(posedge clk) disable iff (!rst_n) in_data && reo_in_first && !reo_in_ready);

endmodule
