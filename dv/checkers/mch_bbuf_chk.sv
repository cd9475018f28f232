// Bound checker of the burst buffer: read handshake, window shape and spacing, job handshake,
// correction records
module mch_bbuf_chk (
    clk,
    rst_n,
    job_valid,
    job_ready,
    job_ctx,
    job_start,
    rd_valid,
    rd_ready,
    rd_data,
    rd_rel,
    rd_first,
    rd_last,
    rd_tag,
    rd_freq,
    done_valid,
    queue_count,
    neg_cp,
    cor_sym,
    job_take,
    cor_hit,
    cor_drop_full,
    rec_count,
    fine_hit,
    fix_now,
    need_record,
    rec_ready,
    abort_pending,
    lost_now
);

  `include "mch_all.vh"
  `include "mch_bbuf.vh"

  input wire clk;
  input wire rst_n;
  input wire job_valid;
  input wire job_ready;
  input wire [MCH_CTX_W-1:0] job_ctx;
  input wire [MCH_TIME_W-1:0] job_start;
  input wire rd_valid;
  input wire rd_ready;
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] rd_data;
  input wire [MCH_REL_W-1:0] rd_rel;
  input wire rd_first;
  input wire rd_last;
  input wire [MCH_TAG_W-1:0] rd_tag;
  input wire done_valid;
  input wire [3:0] queue_count;
  input wire [MCH_BBUF_PEND_W-1:0] neg_cp;
  input wire [MCH_PHASE_W-1:0] rd_freq;
  input wire [MCH_SYM_W-1:0] cor_sym;
  input wire job_take;
  input wire cor_hit;
  input wire cor_drop_full;
  input wire [MCH_BBUF_REC_AW:0] rec_count;
  input wire fine_hit;
  input wire fix_now;
  input wire need_record;
  input wire rec_ready;
  input wire abort_pending;
  input wire lost_now;

  wire take = rd_valid & rd_ready;
  wire [MCH_BBUF_PEND_W-1:0] cp_word = {MCH_BBUF_PEND_W{1'b0}} - neg_cp;
  wire [31:0] cp = {{(32 - MCH_BBUF_PEND_W) {1'b0}}, cp_word};
  wire [MCH_CHAINS*MCH_SAMPLE_W+MCH_REL_W+2+MCH_TAG_W-1:0] rd_word = {
    rd_data, rd_rel, rd_first, rd_last, rd_tag
  };
  wire [MCH_CTX_W+MCH_TIME_W-1:0] job_word = {job_ctx, job_start};
  wire [MCH_NLOG2_W-1:0] nlog2 = rd_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W];
  wire [31:0] n = 32'd1 << nlog2;
  wire [MCH_SHIFT_W-1:0] shift = rd_tag[MCH_TAG_SHIFT_LSB+:MCH_SHIFT_W];
  wire [2:0] flags = {rd_tag[MCH_TAG_AGC_BIT], rd_tag[MCH_TAG_BAD_BIT], rd_tag[MCH_TAG_LAST_BIT]};
  wire [MCH_TAG_W-1:0] one_tag = {{(MCH_TAG_W - 1) {1'b0}}, 1'b1};
  wire [MCH_TAG_W-1:0] fixed_mask = ~((one_tag << MCH_TAG_BAD_BIT) | (one_tag << MCH_TAG_LAST_BIT));

  // window tracking
  reg in_window;
  reg same_burst;
  reg [31:0] beat;
  reg [31:0] prev_rel;
  reg [31:0] first_rel;
  reg [31:0] last_rel;
  reg [MCH_SHIFT_W-1:0] prev_shift;
  wire [MCH_SHIFT_W-1:0] shift_step = shift - prev_shift;
  wire [31:0] gap = rd_rel - last_rel;
  reg [MCH_TAG_W-1:0] prev_tag;
  reg [2:0] prev_flags;
  reg [MCH_PHASE_W-1:0] prev_freq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_window <= 1'b0;
      same_burst <= 1'b0;
      beat <= 32'd0;
      prev_rel <= 32'd0;
      first_rel <= 32'd0;
      last_rel <= 32'd0;
      prev_shift <= {MCH_SHIFT_W{1'b0}};
      prev_tag <= {MCH_TAG_W{1'b0}};
      prev_flags <= 3'd0;
      prev_freq <= {MCH_PHASE_W{1'b0}};
    end else if (take) begin
      prev_rel <= rd_rel;
      prev_tag <= rd_tag;
      prev_flags <= flags;
      prev_freq <= rd_freq;
      beat <= rd_last ? 32'd0 : beat + 32'd1;
      in_window <= ~rd_last;
      if (rd_first) begin
        first_rel  <= rd_rel;
        prev_shift <= shift;
      end
      if (rd_last) begin
        last_rel   <= rd_rel;
        same_burst <= ~rd_tag[MCH_TAG_LAST_BIT];
      end
    end
  end

  // previous-cycle copies for the stability checks
  reg [ $bits(rd_word)-1:0] rd_word_q;
  reg [$bits(job_word)-1:0] job_word_q;

  always @(posedge clk) rd_word_q <= rd_word;
  always @(posedge clk) job_word_q <= job_word;

  // read handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && rd_word == rd_word_q)
  else $error("bbuf: read beat changed while stalled");

  // window shape
  assert property (@(posedge clk) disable iff (!rst_n) take && rd_first |-> !in_window)
  else $error("bbuf: first beat inside a window");
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !rd_first |-> in_window && rd_rel == prev_rel + 32'd1)
  else $error("bbuf: window samples not consecutive");
  assert property (@(posedge clk) disable iff (!rst_n) take |-> rd_last == (beat == n - 32'd1))
  else $error("bbuf: window length is not N");
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !rd_first |-> ((rd_tag ^ prev_tag) & fixed_mask) == {MCH_TAG_W{1'b0}})
  else $error("bbuf: tag changed inside a window");
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !rd_first |-> (prev_flags & ~flags) == 3'd0)
  else $error("bbuf: sticky window flag cleared");
  assert property (@(posedge clk) disable iff (!rst_n)
      take && rd_tag[MCH_TAG_BAD_BIT] |-> rd_tag[MCH_TAG_LAST_BIT])
  else $error("bbuf: bad window does not end the burst");

  // spacing within a burst: no sample used twice, N + CP apart unless shifted
  assert property (@(posedge clk) disable iff (!rst_n)
      take && rd_first && same_burst |-> !gap[31] && gap != 32'd0)
  else $error("bbuf: window overlaps the previous one");
  assert property (@(posedge clk) disable iff (!rst_n)
      take && rd_first && same_burst |->
      rd_rel - first_rel == n + cp
      + {{(32 - MCH_SHIFT_W) {shift_step[MCH_SHIFT_W-1]}}, shift_step})
  else $error("bbuf: window not N + CP plus its shift after the previous one");

  // job handshake and queue
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && job_word == job_word_q)
  else $error("bbuf: job changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 4'd8)
  else $error("bbuf: output queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid)
  else $error("bbuf: done longer than one cycle");

  // correction records: DATA records in symbol order, one FULL record, queue never full
  reg [MCH_SYM_W-1:0] cor_sym_q;
  reg [MCH_SYM_W-1:0] next_sym;
  reg fine_seen;

  always @(posedge clk) cor_sym_q <= cor_sym;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_sym  <= {MCH_SYM_W{1'b0}};
      fine_seen <= 1'b0;
    end else if (job_take) begin
      next_sym  <= {MCH_SYM_W{1'b0}};
      fine_seen <= 1'b0;
    end else begin
      if (cor_hit) next_sym <= next_sym + 1'b1;
      if (fine_hit) fine_seen <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) cor_hit |-> cor_sym_q == next_sym)
  else $error("bbuf: correction record out of symbol order");
  assert property (@(posedge clk) disable iff (!rst_n) fine_hit |-> !fine_seen)
  else $error("bbuf: second record of the FULL window");
  assert property (@(posedge clk) disable iff (!rst_n) !cor_drop_full)
  else $error("bbuf: correction record dropped on a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) rec_count <= MCH_BBUF_REC_DEPTH)
  else $error("bbuf: record queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_now && need_record && !rec_ready |-> abort_pending || lost_now)
  else $error("bbuf: window fixed without its record");
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !rd_first |-> rd_freq == prev_freq)
  else $error("bbuf: frequency step changed inside a window");

endmodule
