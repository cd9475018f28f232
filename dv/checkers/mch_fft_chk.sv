// Bound checker of the FFT: handshakes, reset, window contract, tag FIFO, output order
module mch_fft_chk (
    clk,
    rst_n,
    fft_in_valid,
    fft_in_ready,
    fft_in_first,
    fft_in_last,
    fft_in_tag,
    fft_out_valid,
    fft_out_ready,
    fft_out_data,
    fft_out_bin,
    fft_out_first,
    fft_out_last,
    fft_out_tag,
    win_open,
    pad,
    beat_end,
    step,
    step_copy,
    tagq_push,
    tagq_push_tag,
    tagq_pop,
    tagq_full,
    tagq_empty
);

  `include "mch_all.vh"
  `include "mch_fft.vh"

  input wire clk;
  input wire rst_n;
  input wire fft_in_valid;
  input wire fft_in_ready;
  input wire fft_in_first;
  input wire fft_in_last;
  input wire [MCH_TAG_W-1:0] fft_in_tag;
  input wire fft_out_valid;
  input wire fft_out_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] fft_out_data;
  input wire [MCH_BIN_W-1:0] fft_out_bin;
  input wire fft_out_first;
  input wire fft_out_last;
  input wire [MCH_TAG_W-1:0] fft_out_tag;
  input wire win_open;
  input wire pad;
  input wire beat_end;
  input wire step;
  input wire [MCH_FFT_STAGES-1:0] step_copy;
  input wire tagq_push;
  input wire [MCH_TAG_W-1:0] tagq_push_tag;
  input wire tagq_pop;
  input wire tagq_full;
  input wire tagq_empty;

  wire accept = fft_in_valid & fft_in_ready;
  wire take = fft_out_valid & fft_out_ready;
  wire [MCH_NLOG2_W-1:0] nlog2 = fft_out_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W];

  // output sequence: positions 0..N-1 in order, bins their bit reversal
  reg expect_first;
  reg [MCH_BIN_W:0] position;
  reg [MCH_TAG_W-1:0] symbol_tag;

  function automatic [MCH_BIN_W-1:0] reverse_bits(input [MCH_BIN_W-1:0] value,
                                                  input [MCH_NLOG2_W-1:0] bits);
    reverse_bits = '0;
    for (int i = 0; i < MCH_BIN_W; i++) begin
      if (i < bits) reverse_bits[bits-1-i] = value[i];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_first <= 1'b1;
      position <= '0;
      symbol_tag <= '0;
    end else if (take) begin
      expect_first <= fft_out_last;
      position <= fft_out_last ? '0 : position + 1'b1;
      if (fft_out_first) symbol_tag <= fft_out_tag;
    end
  end

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // nothing offered or accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !fft_in_ready && !fft_out_valid);

  // output handshake
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_out_valid && !fft_out_ready |=> fft_out_valid && $stable(
      fft_out_data
  ) && $stable(
      fft_out_bin
  ) && $stable(
      fft_out_first
  ) && $stable(
      fft_out_last
  ) && $stable(
      fft_out_tag
  ));

  a_out_first :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> fft_out_first == expect_first);

  a_out_bin :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> fft_out_bin == reverse_bits(
      position[MCH_BIN_W-1:0], nlog2
  ));

  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> fft_out_last == (position == (1 << nlog2) - 1));

  a_out_tag_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && !fft_out_first |-> fft_out_tag == symbol_tag);

  a_out_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n) fft_out_valid |-> !tagq_empty);

  // every stage's copy of the step enable follows the original
  a_step_copies :
  assert property (@(posedge clk) disable iff (!rst_n) step_copy == {MCH_FFT_STAGES{step}});

  // input window contract and stepping
  a_in_first_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> fft_in_first == !win_open);

  a_in_last_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) accept && beat_end |-> fft_in_last);

  a_in_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && (!fft_out_valid || fft_out_ready) && !pad && (win_open || !tagq_full) |-> fft_in_ready);

  a_hold_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n) win_open && !pad && !accept |-> !step);

  a_drain_between_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
    !win_open && !tagq_empty && (!fft_out_valid || fft_out_ready) |-> step);

  // tag FIFO
  a_tagq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) tagq_push |-> !tagq_full);

  a_tagq_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) tagq_pop |-> !tagq_empty);

  // pushed tag: first beat's fields, BAD and LAST ORed over the window
  reg [MCH_TAG_W-1:0] window_tag;
  reg [MCH_TAG_W-1:0] window_tag_next;

  always @(*) begin
    window_tag_next = win_open ? window_tag : fft_in_tag;
    window_tag_next[MCH_TAG_BAD_BIT] = window_tag_next[MCH_TAG_BAD_BIT] | fft_in_tag[MCH_TAG_BAD_BIT];
    window_tag_next[MCH_TAG_LAST_BIT] = window_tag_next[MCH_TAG_LAST_BIT] | fft_in_tag[MCH_TAG_LAST_BIT];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_tag <= '0;
    else if (accept) window_tag <= window_tag_next;
  end

  a_tagq_push_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    tagq_push == (accept && (beat_end || fft_in_last)));

  a_tagq_push_tag :
  assert property (@(posedge clk) disable iff (!rst_n) tagq_push |-> tagq_push_tag == window_tag_next);

  // bad bit first seen on a beat after the window's first
  c_bad_mid_window :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept && win_open && fft_in_tag[MCH_TAG_BAD_BIT] && !window_tag[MCH_TAG_BAD_BIT]);

  c_size_change :
  cover property (@(posedge clk) disable iff (!rst_n)
    take && fft_out_first && nlog2 != symbol_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W]);

endmodule
