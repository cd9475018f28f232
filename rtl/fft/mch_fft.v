// Variable-size FFT, 256 to 4,096 points, four chains in lockstep.
// A radix-2^2 delay-feedback pipeline of twelve butterfly stages and five twiddle
// multipliers; a symbol of N = 2^n points uses the last n stages and passes through
// the first ones as pure delays, so every size has the same latency. The whole pipeline
// steps together: it holds while its output waits or while a window is open and no
// sample arrives, and between windows it steps on empty slots so the last symbol drains.
module mch_fft (
    clk,
    rst_n,
    fft_in_valid,
    fft_in_ready,
    fft_in_data,
    fft_in_first,
    fft_in_last,
    fft_in_tag,
    fft_out_valid,
    fft_out_ready,
    fft_out_data,
    fft_out_bin,
    fft_out_first,
    fft_out_last,
    fft_out_tag
);

  `include "mch_all.vh"
  `include "mch_fft.vh"

  localparam integer DATA_W = MCH_CHAINS * MCH_FFT_ICPLX_W;
  localparam signed [MCH_FFT_INT_W-1:0] OUT_MAX = (1 << (MCH_FFT_W - 1)) - 1;
  localparam signed [MCH_FFT_INT_W-1:0] OUT_MIN = -(1 << (MCH_FFT_W - 1));
  localparam [MCH_NLOG2_W-1:0] NLOG2_MIN = MCH_NLOG2_MIN[MCH_NLOG2_W-1:0];
  localparam [MCH_NLOG2_W-1:0] NLOG2_MAX = MCH_NLOG2_MAX[MCH_NLOG2_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire fft_in_valid;
  output wire fft_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] fft_in_data;
  // A window starts with the first beat after the previous one ended, so the first
  // flag is only compared by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire fft_in_first;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire fft_in_last;
  input wire [MCH_TAG_W-1:0] fft_in_tag;
  output wire fft_out_valid;
  input wire fft_out_ready;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] fft_out_data;
  output wire [MCH_BIN_W-1:0] fft_out_bin;
  output wire fft_out_first;
  output wire fft_out_last;
  output wire [MCH_TAG_W-1:0] fft_out_tag;

  // size helpers
  function [MCH_NLOG2_W-1:0] clamp_nlog2;
    input [MCH_NLOG2_W-1:0] nlog2;
    begin
      if (nlog2 < NLOG2_MIN) begin
        clamp_nlog2 = NLOG2_MIN;
      end else if (nlog2 > NLOG2_MAX) begin
        clamp_nlog2 = NLOG2_MAX;
      end else begin
        clamp_nlog2 = nlog2;
      end
    end
  endfunction

  function [MCH_FFT_POS_W-1:0] pos_mask;
    input [MCH_NLOG2_W-1:0] nlog2;
    begin
      pos_mask = ~({MCH_FFT_POS_W{1'b1}} << clamp_nlog2(nlog2));
    end
  endfunction

  function [MCH_FFT_W-1:0] sat_out;
    input signed [MCH_FFT_INT_W-1:0] value;
    begin
      if (value > OUT_MAX) begin
        sat_out = OUT_MAX[MCH_FFT_W-1:0];
      end else if (value < OUT_MIN) begin
        sat_out = OUT_MIN[MCH_FFT_W-1:0];
      end else begin
        sat_out = value[MCH_FFT_W-1:0];
      end
    end
  endfunction

  // stall control
  wire out_valid;
  wire can_move;
  wire accept;
  wire step;
  wire tagq_full;
  wire tagq_empty;
  reg win_open_q;
  reg pad_q;
  reg [MCH_FFT_POS_W-1:0] win_pos_q;
  reg [MCH_FFT_POS_W-1:0] win_mask_q;
  wire [MCH_FFT_POS_W-1:0] beat_pos;
  wire [MCH_FFT_POS_W-1:0] beat_mask;
  wire beat_end;

  assign can_move = ~out_valid | fft_out_ready;
  assign fft_in_ready = rst_n & can_move & ~pad_q & (win_open_q | ~tagq_full);
  assign accept = fft_in_valid & fft_in_ready;
  assign step = can_move & (accept | pad_q | (~win_open_q & ~tagq_empty));

  // Step enable copies, one per stage. The step enables every register of the pipeline, so
  // each stage forms it from its own copies of the window and output state instead of
  // sharing one net from a single register. Synthesis must keep the copies apart.
  localparam integer STEP_COPIES = MCH_FFT_STAGES;

  (* keep = "true" *)reg  [STEP_COPIES-1:0] dup_open_q;
  (* keep = "true" *)reg  [STEP_COPIES-1:0] dup_pad_q;
  (* keep = "true" *)reg  [STEP_COPIES-1:0] dup_out_valid_q;
  wire [STEP_COPIES-1:0] step_copy;
  wire [STEP_COPIES-1:0] copy_can_move;
  wire [STEP_COPIES-1:0] copy_accept;

  assign copy_can_move = ~dup_out_valid_q | {STEP_COPIES{fft_out_ready}};
  assign copy_accept = {STEP_COPIES{fft_in_valid & rst_n & ~tagq_full}} & copy_can_move & ~dup_pad_q |
      {STEP_COPIES{fft_in_valid & rst_n}} & copy_can_move & ~dup_pad_q & dup_open_q;
  assign step_copy = copy_can_move & (copy_accept | dup_pad_q | (~dup_open_q & {STEP_COPIES{~tagq_empty}}));

  // window sequencing and padding
  assign beat_pos = win_open_q ? win_pos_q : {MCH_FFT_POS_W{1'b0}};
  assign beat_mask = win_open_q ? win_mask_q : pos_mask(fft_in_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W]);
  assign beat_end = (beat_pos == beat_mask);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_open_q <= 1'b0;
      pad_q <= 1'b0;
      win_pos_q <= {MCH_FFT_POS_W{1'b0}};
      win_mask_q <= {MCH_FFT_POS_W{1'b0}};
    end else if (accept) begin
      win_mask_q <= beat_mask;
      win_pos_q <= beat_pos + 1'b1;
      win_open_q <= ~beat_end;
      pad_q <= ~beat_end & fft_in_last;
    end else if (step && pad_q) begin
      win_pos_q <= win_pos_q + 1'b1;
      win_open_q <= ~beat_end;
      pad_q <= ~beat_end;
    end
  end

  // copies of the window state, same next state as the originals
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dup_open_q <= {STEP_COPIES{1'b0}};
      dup_pad_q  <= {STEP_COPIES{1'b0}};
    end else if (accept) begin
      dup_open_q <= {STEP_COPIES{~beat_end}};
      dup_pad_q  <= {STEP_COPIES{~beat_end & fft_in_last}};
    end else if (step && pad_q) begin
      dup_open_q <= {STEP_COPIES{~beat_end}};
      dup_pad_q  <= {STEP_COPIES{~beat_end}};
    end
  end

  // window tag
  // The burst buffer can raise BAD and LAST in mid-window when it loses a sample, so we
  // OR both bits over every beat and push the tag when the window's last beat is taken.
  reg [MCH_TAG_W-1:0] win_tag_q;
  reg [MCH_TAG_W-1:0] beat_tag;

  always @(*) begin
    beat_tag = win_open_q ? win_tag_q : fft_in_tag;
    beat_tag[MCH_TAG_BAD_BIT] = beat_tag[MCH_TAG_BAD_BIT] | fft_in_tag[MCH_TAG_BAD_BIT];
    beat_tag[MCH_TAG_LAST_BIT] = beat_tag[MCH_TAG_LAST_BIT] | fft_in_tag[MCH_TAG_LAST_BIT];
  end

  always @(posedge clk) begin
    if (accept) begin
      win_tag_q <= beat_tag;
    end
  end

  // tag FIFO, pushed with a window's last input beat and popped with its last output beat
  reg [MCH_TAG_W-1:0] tagq_mem[0:MCH_FFT_TAGQ_DEPTH-1];
  reg [MCH_FFT_TAGQ_AW:0] tagq_wr_q;
  reg [MCH_FFT_TAGQ_AW:0] tagq_rd_q;
  wire tagq_push;
  wire tagq_pop;
  wire [MCH_TAG_W-1:0] head_tag;
  wire [MCH_NLOG2_W-1:0] head_nlog2;

  assign tagq_push = accept & (beat_end | fft_in_last);
  assign tagq_pop = out_valid & fft_out_ready & fft_out_last;
  assign tagq_empty = (tagq_wr_q == tagq_rd_q);
  assign tagq_full = (tagq_wr_q[MCH_FFT_TAGQ_AW] != tagq_rd_q[MCH_FFT_TAGQ_AW]) &&
      (tagq_wr_q[MCH_FFT_TAGQ_AW-1:0] == tagq_rd_q[MCH_FFT_TAGQ_AW-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tagq_wr_q <= {(MCH_FFT_TAGQ_AW + 1) {1'b0}};
      tagq_rd_q <= {(MCH_FFT_TAGQ_AW + 1) {1'b0}};
    end else begin
      if (tagq_push) begin
        tagq_wr_q <= tagq_wr_q + 1'b1;
      end
      if (tagq_pop) begin
        tagq_rd_q <= tagq_rd_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (tagq_push) begin
      tagq_mem[tagq_wr_q[MCH_FFT_TAGQ_AW-1:0]] <= beat_tag;
    end
  end

  assign head_tag   = tagq_mem[tagq_rd_q[MCH_FFT_TAGQ_AW-1:0]];
  assign head_nlog2 = clamp_nlog2(head_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W]);

  // input register
  reg in_valid_q;
  reg in_first_q;
  reg [MCH_FFT_POS_W-1:0] in_pos_q;
  reg [DATA_W-1:0] in_data_q;
  wire [DATA_W-1:0] in_data_ext;

  genvar c;
  generate
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin : g_extend
      wire [MCH_FFT_W-1:0] in_re;
      wire [MCH_FFT_W-1:0] in_im;

      assign in_re = fft_in_data[c*MCH_CPLX_W+:MCH_FFT_W];
      assign in_im = fft_in_data[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W];
      assign in_data_ext[c*MCH_FFT_ICPLX_W+:MCH_FFT_ICPLX_W] = {
        {(MCH_FFT_INT_W - MCH_FFT_W) {in_im[MCH_FFT_W-1]}},
        in_im,
        {(MCH_FFT_INT_W - MCH_FFT_W) {in_re[MCH_FFT_W-1]}},
        in_re
      };
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_pos_q   <= {MCH_FFT_POS_W{1'b0}};
    end else if (step) begin
      in_valid_q <= accept | pad_q;
      in_first_q <= accept & ~win_open_q;
      in_pos_q   <= beat_pos;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      in_data_q <= accept ? in_data_ext : {DATA_W{1'b0}};
    end
  end

  // butterfly stages and twiddle multipliers
  wire [MCH_FFT_STAGES:0] stage_valid;
  wire [MCH_FFT_STAGES:0] stage_first;
  wire [MCH_FFT_POS_W-1:0] stage_pos[0:MCH_FFT_STAGES];
  wire [DATA_W-1:0] stage_data[0:MCH_FFT_STAGES];

  assign stage_valid[0] = in_valid_q;
  assign stage_first[0] = in_first_q;
  assign stage_pos[0]   = in_pos_q;
  assign stage_data[0]  = in_data_q;

  genvar s;
  generate
    for (s = 0; s < MCH_FFT_STAGES; s = s + 1) begin : g_stage
      wire bf_valid;
      wire bf_first;
      wire [MCH_FFT_POS_W-1:0] bf_pos;
      wire [DATA_W-1:0] bf_data;

      mch_fft_bf #(
          .STAGE(s)
      ) u_bf (
          .clk(clk),
          .rst_n(rst_n),
          .bf_step(step_copy[s]),
          .bf_in_valid(stage_valid[s]),
          .bf_in_first(stage_first[s]),
          .bf_in_pos(stage_pos[s]),
          .bf_in_data(stage_data[s]),
          .bf_out_valid(bf_valid),
          .bf_out_first(bf_first),
          .bf_out_pos(bf_pos),
          .bf_out_data(bf_data)
      );

      if ((s % 2 == 1) && (s < 2 * MCH_FFT_PAIRS_TW)) begin : g_twiddle
        mch_fft_twiddle #(
            .PAIR(s / 2)
        ) u_twiddle (
            .clk(clk),
            .rst_n(rst_n),
            .tw_step(step_copy[s]),
            .tw_in_valid(bf_valid),
            .tw_in_first(bf_first),
            .tw_in_pos(bf_pos),
            .tw_in_data(bf_data),
            .tw_out_valid(stage_valid[s+1]),
            .tw_out_first(stage_first[s+1]),
            .tw_out_pos(stage_pos[s+1]),
            .tw_out_data(stage_data[s+1])
        );
      end else begin : g_direct
        assign stage_valid[s+1] = bf_valid;
        assign stage_first[s+1] = bf_first;
        assign stage_pos[s+1]   = bf_pos;
        assign stage_data[s+1]  = bf_data;
      end
    end
  endgenerate

  // output register
  reg out_valid_q;
  reg out_first_q;
  reg [MCH_FFT_POS_W-1:0] out_pos_q;
  reg [MCH_CHAINS*MCH_CPLX_W-1:0] out_data_q;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] out_data_sat;

  generate
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin : g_sat
      assign out_data_sat[c*MCH_CPLX_W+:MCH_CPLX_W] = {
        sat_out(stage_data[MCH_FFT_STAGES][c*MCH_FFT_ICPLX_W+MCH_FFT_INT_W+:MCH_FFT_INT_W]),
        sat_out(stage_data[MCH_FFT_STAGES][c*MCH_FFT_ICPLX_W+:MCH_FFT_INT_W])
      };
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_pos_q   <= {MCH_FFT_POS_W{1'b0}};
    end else if (step) begin
      out_valid_q <= stage_valid[MCH_FFT_STAGES];
      out_first_q <= stage_first[MCH_FFT_STAGES];
      out_pos_q   <= stage_pos[MCH_FFT_STAGES];
    end else if (fft_out_ready) begin
      // taken while the pipeline holds for a missing input sample
      out_valid_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dup_out_valid_q <= {STEP_COPIES{1'b0}};
    end else if (step) begin
      dup_out_valid_q <= {STEP_COPIES{stage_valid[MCH_FFT_STAGES]}};
    end else if (fft_out_ready) begin
      dup_out_valid_q <= {STEP_COPIES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (step) begin
      out_data_q <= out_data_sat;
    end
  end

  // bin index: bit reversal over n bits
  wire [MCH_FFT_POS_W-1:0] pos_reversed;
  wire [MCH_FFT_POS_W-1:0] bin_index;

  generate
    for (c = 0; c < MCH_FFT_POS_W; c = c + 1) begin : g_reverse
      assign pos_reversed[c] = out_pos_q[MCH_FFT_POS_W-1-c];
    end
  endgenerate

  assign bin_index = pos_reversed >> (NLOG2_MAX - head_nlog2);

  assign out_valid = out_valid_q;
  assign fft_out_valid = out_valid_q;
  assign fft_out_data = out_data_q;
  assign fft_out_bin = bin_index[MCH_BIN_W-1:0];
  assign fft_out_first = out_first_q;
  assign fft_out_last = out_valid_q & (out_pos_q == pos_mask(head_nlog2));
  assign fft_out_tag = head_tag;

endmodule
