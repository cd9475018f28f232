// Record of recent AGC gain steps for the burst buffer. Each chain keeps the sample indexes of
// its last few steps; the window being read is compared against all of them every cycle, and a
// sweep drops entries too old to lie in any readable window.
module mch_bbuf_steps (
    clk,
    rst_n,
    steps_wr_valid,
    steps_wr_time,
    steps_wr_blank,
    steps_wr_index,
    steps_win_start,
    steps_win_id,
    steps_win_mask,
    steps_chain_mask,
    steps_hit,
    steps_hit_id
);

  `include "mch_all.vh"
  `include "mch_bbuf.vh"

  input wire clk;
  input wire rst_n;
  input wire steps_wr_valid;
  input wire [MCH_BBUF_IDX_W-1:0] steps_wr_time;
  input wire [MCH_CHAINS-1:0] steps_wr_blank;
  input wire [MCH_BBUF_IDX_W-1:0] steps_wr_index;
  input wire [MCH_BBUF_IDX_W-1:0] steps_win_start;
  input wire steps_win_id;
  // The mask is all ones above the largest FFT size, so only its low half is compared.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCH_BBUF_IDX_W-1:0] steps_win_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MCH_CHAINS-1:0] steps_chain_mask;
  output wire steps_hit;
  output wire steps_hit_id;

  localparam integer Entries = MCH_CHAINS * MCH_BBUF_STEP_NUM;
  localparam integer EntryAw = MCH_BBUF_STEP_AW + 2;
  localparam integer HalfW = MCH_BBUF_IDX_W / 2;

  reg [MCH_BBUF_IDX_W-1:0] time_q[0:Entries-1];
  reg [Entries-1:0] valid_q;
  reg [MCH_CHAINS*MCH_BBUF_STEP_AW-1:0] wptr_q;
  reg [MCH_CHAINS-1:0] prev_blank_q;
  reg [EntryAw-1:0] sweep_q;
  reg [EntryAw-1:0] sweep_idx_q;
  reg [MCH_BBUF_IDX_W-1:0] sweep_time_q;
  reg [Entries-1:0] written_q;
  reg [HalfW-1:0] diff_low_q[0:Entries-1];
  reg [Entries-1:0] high_zero_q;
  reg [Entries-1:0] cand_q;
  reg id1_q;
  reg hit_q;
  reg id2_q;

  wire [MCH_CHAINS-1:0] step = {MCH_CHAINS{steps_wr_valid}} & steps_wr_blank & ~prev_blank_q;

  // Sweep of old entries, one cycle behind the read of the entry's time. An entry rewritten in
  // that cycle is skipped, because the time read was its old one.
  wire [MCH_BBUF_IDX_W-1:0] sweep_age = steps_wr_index - sweep_time_q;
  wire sweep_old = ~sweep_age[MCH_BBUF_IDX_W-1]
                   & (sweep_age[MCH_BBUF_IDX_W-2:MCH_BBUF_STEP_AGE_LOG2] != 0)
                   & ~written_q[sweep_idx_q];
  reg [Entries-1:0] written_d;

  integer e;
  integer c;

  // t - s split in halves: the high half of the difference is zero exactly when the high
  // halves differ by the borrow of the low half, which keeps the carry chains at 16 bits
  function [HalfW:0] split_diff;
    input [MCH_BBUF_IDX_W-1:0] step_time;
    input [MCH_BBUF_IDX_W-1:0] win_start;
    reg [  HalfW:0] low;
    reg [HalfW-1:0] high;
    begin
      low = {1'b0, step_time[HalfW-1:0]} - {1'b0, win_start[HalfW-1:0]};
      high = step_time[MCH_BBUF_IDX_W-1:HalfW] - win_start[MCH_BBUF_IDX_W-1:HalfW];
      split_diff = {(high == {{(HalfW - 1) {1'b0}}, low[HalfW]}), low[HalfW-1:0]};
    end
  endfunction

  // record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < Entries; e = e + 1) begin
        time_q[e] <= {MCH_BBUF_IDX_W{1'b0}};
      end
      valid_q <= {Entries{1'b0}};
      wptr_q <= {(MCH_CHAINS * MCH_BBUF_STEP_AW) {1'b0}};
      prev_blank_q <= {MCH_CHAINS{1'b0}};
      sweep_q <= {EntryAw{1'b0}};
      sweep_idx_q <= {EntryAw{1'b0}};
      sweep_time_q <= {MCH_BBUF_IDX_W{1'b0}};
      written_q <= {Entries{1'b0}};
    end else begin
      sweep_q <= sweep_q + 1'b1;
      sweep_idx_q <= sweep_q;
      sweep_time_q <= time_q[sweep_q];
      written_q <= written_d;
      if (sweep_old) begin
        valid_q[sweep_idx_q] <= 1'b0;
      end
      if (steps_wr_valid) begin
        prev_blank_q <= steps_wr_blank;
      end
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        if (step[c]) begin
          time_q[{c[1:0], wptr_q[c*MCH_BBUF_STEP_AW+:MCH_BBUF_STEP_AW]}] <= steps_wr_time;
          valid_q[{c[1:0], wptr_q[c*MCH_BBUF_STEP_AW+:MCH_BBUF_STEP_AW]}] <= 1'b1;
          wptr_q[c*MCH_BBUF_STEP_AW+:MCH_BBUF_STEP_AW] <= wptr_q[c*MCH_BBUF_STEP_AW+:MCH_BBUF_STEP_AW] + 1'b1;
        end
      end
    end
  end

  integer w;

  always @(*) begin
    written_d = {Entries{1'b0}};
    for (w = 0; w < MCH_CHAINS; w = w + 1) begin
      if (step[w]) begin
        written_d[{w[1:0], wptr_q[w*MCH_BBUF_STEP_AW+:MCH_BBUF_STEP_AW]}] = 1'b1;
      end
    end
  end

  // compare with the window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < Entries; e = e + 1) begin
        diff_low_q[e] <= {HalfW{1'b0}};
      end
      high_zero_q <= {Entries{1'b0}};
      cand_q <= {Entries{1'b0}};
      id1_q <= 1'b0;
      hit_q <= 1'b0;
      id2_q <= 1'b0;
    end else begin
      for (e = 0; e < Entries; e = e + 1) begin
        {high_zero_q[e], diff_low_q[e]} <= split_diff(time_q[e], steps_win_start);
        cand_q[e] <= valid_q[e] & steps_chain_mask[e/MCH_BBUF_STEP_NUM];
      end
      id1_q <= steps_win_id;
      hit_q <= 1'b0;
      for (e = 0; e < Entries; e = e + 1) begin
        if (cand_q[e] && high_zero_q[e] &&
            ((diff_low_q[e] & steps_win_mask[HalfW-1:0]) == {HalfW{1'b0}})) begin
          hit_q <= 1'b1;
        end
      end
      id2_q <= id1_q;
    end
  end

  assign steps_hit = hit_q;
  assign steps_hit_id = id2_q;

endmodule
