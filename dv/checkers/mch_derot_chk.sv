// Bound checker of the derotator: handshakes, queue bound, window framing and epoch
module mch_derot_chk (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    in_rel,
    in_first,
    in_last,
    in_tag,
    in_freq,
    out_valid,
    out_ready,
    out_data,
    out_first,
    out_last,
    out_tag,
    occupancy,
    queue_count,
    job_valid,
    job_ctx,
    next_valid,
    burst_start,
    burst_ctx
);

  `include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_ready;
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] in_data;
  input wire [MCH_REL_W-1:0] in_rel;
  input wire in_first;
  input wire in_last;
  input wire [MCH_TAG_W-1:0] in_tag;
  input wire [MCH_PHASE_W-1:0] in_freq;
  input wire out_valid;
  input wire out_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] out_data;
  input wire out_first;
  input wire out_last;
  input wire [MCH_TAG_W-1:0] out_tag;
  input wire [4:0] occupancy;
  input wire [4:0] queue_count;
  input wire job_valid;
  input wire [MCH_CTX_W-1:0] job_ctx;
  input wire next_valid;
  input wire burst_start;
  input wire [MCH_CTX_W-1:0] burst_ctx;

  wire take = out_valid & out_ready;
  wire [MCH_CHAINS*MCH_SAMPLE_W+MCH_REL_W+2+MCH_TAG_W+MCH_PHASE_W-1:0] in_word = {
    in_data, in_rel, in_first, in_last, in_tag, in_freq
  };
  wire [MCH_CHAINS*MCH_CPLX_W+2+MCH_TAG_W-1:0] out_word = {out_data, out_first, out_last, out_tag};
  wire [31:0] n = 32'd1 << out_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W];
  wire [MCH_TAG_W-1:0] one_tag = {{(MCH_TAG_W - 1) {1'b0}}, 1'b1};
  wire [MCH_TAG_W-1:0] fixed_mask = ~((one_tag << MCH_TAG_BAD_BIT) | (one_tag << MCH_TAG_LAST_BIT));
  reg [31:0] beat;
  reg [MCH_TAG_W-1:0] prev_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= 32'd0;
      prev_tag <= {MCH_TAG_W{1'b0}};
    end else if (take) begin
      beat <= out_last ? 32'd0 : beat + 32'd1;
      prev_tag <= out_tag;
    end
  end

  // previous-cycle copies for the stability checks
  reg [ $bits(in_word)-1:0] in_word_q;
  reg [$bits(out_word)-1:0] out_word_q;

  always @(posedge clk) in_word_q <= in_word;
  always @(posedge clk) out_word_q <= out_word;

  // handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && in_word == in_word_q)
  else $error("derot: input beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && out_word == out_word_q)
  else $error("derot: output beat changed while stalled");

  // queue bound
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= 5'd16 && queue_count <= occupancy)
  else $error("derot: output queue overrun");

  // windows leave whole, with one epoch each
  assert property (@(posedge clk) disable iff (!rst_n) take |-> out_first == (beat == 32'd0))
  else $error("derot: first beat out of place");
  assert property (@(posedge clk) disable iff (!rst_n) take |-> out_last == (beat == n - 32'd1))
  else $error("derot: window length is not N");
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !out_first |-> ((out_tag ^ prev_tag) & fixed_mask) == {MCH_TAG_W{1'b0}})
  else $error("derot: tag or epoch changed inside a window");

  // burst fields: one job waits at most, and a SHORT window starts on its own job's fields
  reg [MCH_CTX_W-1:0] job_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_ctx_q <= {MCH_CTX_W{1'b0}};
    else if (job_valid) job_ctx_q <= job_ctx;
  end

  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !next_valid || burst_start)
  else $error("derot: job fields arrived while the next copy was still waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_start |-> next_valid && burst_ctx == job_ctx_q)
  else $error("derot: SHORT window started without its job's fields");

endmodule
