// Burst buffer: one circular single-port RAM per chain, written at the sample time and read
// back as FFT windows by the shared window sequencer. Cycles alternate between a write slot
// and a read slot; each word holds two samples, so both streams run at one sample per clock.
// Read data joins its window fields in a short queue that takes the read port's backpressure.
module mch_bbuf (
    clk,
    rst_n,
    bbuf_wr_valid,
    bbuf_wr_time,
    bbuf_wr_data,
    bbuf_wr_blank,
    bbuf_job_valid,
    bbuf_job_ready,
    bbuf_job_ctx,
    bbuf_job_start,
    bbuf_job_nlog2,
    bbuf_job_cp,
    bbuf_job_ndata,
    bbuf_job_chains,
    bbuf_job_wstart,
    bbuf_fine_valid,
    bbuf_fine_ctx,
    bbuf_fine_delta,
    bbuf_cor_valid,
    bbuf_cor_ctx,
    bbuf_cor_sym,
    bbuf_cor_freq,
    bbuf_cor_slip,
    bbuf_abort_valid,
    bbuf_abort_ctx,
    bbuf_rd_valid,
    bbuf_rd_ready,
    bbuf_rd_data,
    bbuf_rd_rel,
    bbuf_rd_first,
    bbuf_rd_last,
    bbuf_rd_tag,
    bbuf_rd_freq,
    bbuf_done_valid,
    bbuf_done_ctx,
    bbuf_done_nsym,
    bbuf_done_status,
    bbuf_done_flags,
    bbuf_backlog
);

  `include "mch_all.vh"
  `include "mch_bbuf.vh"

  input wire clk;
  input wire rst_n;
  input wire bbuf_wr_valid;
  // Only the low 32 bits of the sample time are used: indexes are compared modulo 2^32.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCH_TIME_W-1:0] bbuf_wr_time;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] bbuf_wr_data;
  input wire [MCH_CHAINS-1:0] bbuf_wr_blank;
  input wire bbuf_job_valid;
  output wire bbuf_job_ready;
  input wire [MCH_CTX_W-1:0] bbuf_job_ctx;
  input wire [MCH_TIME_W-1:0] bbuf_job_start;
  input wire [MCH_NLOG2_W-1:0] bbuf_job_nlog2;
  input wire [MCH_CP_W-1:0] bbuf_job_cp;
  input wire [MCH_SYM_W-1:0] bbuf_job_ndata;
  input wire [MCH_CHAINS-1:0] bbuf_job_chains;
  input wire [MCH_TIME_W-1:0] bbuf_job_wstart;
  input wire bbuf_fine_valid;
  input wire [MCH_CTX_W-1:0] bbuf_fine_ctx;
  input wire [MCH_SHIFT_W-1:0] bbuf_fine_delta;
  input wire bbuf_cor_valid;
  input wire [MCH_CTX_W-1:0] bbuf_cor_ctx;
  input wire [MCH_SYM_W-1:0] bbuf_cor_sym;
  input wire [MCH_PHASE_W-1:0] bbuf_cor_freq;
  input wire [MCH_DELTA_W-1:0] bbuf_cor_slip;
  input wire bbuf_abort_valid;
  input wire [MCH_CTX_W-1:0] bbuf_abort_ctx;
  output wire bbuf_rd_valid;
  input wire bbuf_rd_ready;
  output wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] bbuf_rd_data;
  output wire [MCH_REL_W-1:0] bbuf_rd_rel;
  output wire bbuf_rd_first;
  output wire bbuf_rd_last;
  output wire [MCH_TAG_W-1:0] bbuf_rd_tag;
  output wire [MCH_PHASE_W-1:0] bbuf_rd_freq;
  output wire bbuf_done_valid;
  output wire [MCH_CTX_W-1:0] bbuf_done_ctx;
  output wire [MCH_SYM_W-1:0] bbuf_done_nsym;
  output wire [MCH_STATUS_W-1:0] bbuf_done_status;
  output wire [MCH_FLAGS_W-1:0] bbuf_done_flags;
  output wire [MCH_BUF_AW:0] bbuf_backlog;

  localparam integer DataW = MCH_CHAINS * MCH_SAMPLE_W;
  localparam integer EntryW = MCH_PHASE_W + MCH_TAG_W + 2 + MCH_REL_W + DataW;
  localparam integer CountW = MCH_BBUF_QUEUE_AW + 1;

  // slot phase: read slot when high
  reg rslot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rslot_q <= 1'b0;
    end else begin
      rslot_q <= ~rslot_q;
    end
  end

  // write side
  reg [DataW-1:0] even_data_q;
  reg wpend_q;
  reg [MCH_BBUF_WAW-1:0] waddr_q;
  reg [MCH_CHAINS*MCH_BBUF_WORD_W-1:0] wdata_q;
  reg [MCH_BBUF_IDX_W-1:0] wpend_index_q;
  reg [MCH_BBUF_IDX_W-1:0] wr_index_q;
  reg [MCH_BBUF_IDX_W-1:0] ram_index_q;

  wire write_now = ~rslot_q & wpend_q;
  wire pair_done = bbuf_wr_valid & bbuf_wr_time[0];

  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_data_q <= {DataW{1'b0}};
      wpend_q <= 1'b0;
      waddr_q <= {MCH_BBUF_WAW{1'b0}};
      wdata_q <= {(MCH_CHAINS * MCH_BBUF_WORD_W) {1'b0}};
      wpend_index_q <= {MCH_BBUF_IDX_W{1'b0}};
      wr_index_q <= {MCH_BBUF_IDX_W{1'b0}};
      ram_index_q <= {MCH_BBUF_IDX_W{1'b0}};
    end else begin
      if (bbuf_wr_valid) begin
        wr_index_q <= bbuf_wr_time[MCH_BBUF_IDX_W-1:0] + 1'b1;
        if (!bbuf_wr_time[0]) begin
          even_data_q <= bbuf_wr_data;
        end
      end
      if (pair_done) begin
        wpend_q <= 1'b1;
        waddr_q <= bbuf_wr_time[MCH_BUF_AW-1:1];
        for (c = 0; c < MCH_CHAINS; c = c + 1) begin
          wdata_q[c*MCH_BBUF_WORD_W+:MCH_BBUF_WORD_W] <= {
            bbuf_wr_data[c*MCH_SAMPLE_W+:MCH_SAMPLE_W], even_data_q[c*MCH_SAMPLE_W+:MCH_SAMPLE_W]
          };
        end
        wpend_index_q <= bbuf_wr_time[MCH_BBUF_IDX_W-1:0] + 1'b1;
      end else if (write_now) begin
        wpend_q <= 1'b0;
      end
      if (write_now) begin
        ram_index_q <= wpend_index_q;
      end
    end
  end

  // sequencer
  wire seq_issue;
  wire [MCH_BBUF_WAW-1:0] seq_issue_addr;
  wire seq_issue_two;
  wire seq_issue_hi;
  wire [MCH_REL_W-1:0] seq_issue_rel;
  wire seq_issue_first;
  wire seq_issue_last_a;
  wire seq_issue_last_b;
  wire [MCH_TAG_W-1:0] seq_issue_tag;
  wire [MCH_PHASE_W-1:0] seq_issue_freq;
  wire [MCH_BBUF_IDX_W-1:0] seq_win_start;
  wire seq_win_id;
  wire [MCH_BBUF_IDX_W-1:0] seq_win_mask;
  wire [MCH_CHAINS-1:0] seq_chain_mask;
  wire steps_hit;
  wire steps_hit_id;
  wire room;

  mch_bbuf_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .seq_rslot(rslot_q),
      .seq_job_valid(bbuf_job_valid),
      .seq_job_ready(bbuf_job_ready),
      .seq_job_ctx(bbuf_job_ctx),
      .seq_job_start(bbuf_job_start),
      .seq_job_nlog2(bbuf_job_nlog2),
      .seq_job_cp(bbuf_job_cp),
      .seq_job_ndata(bbuf_job_ndata),
      .seq_job_chains(bbuf_job_chains),
      .seq_job_wstart(bbuf_job_wstart),
      .seq_fine_valid(bbuf_fine_valid),
      .seq_fine_ctx(bbuf_fine_ctx),
      .seq_fine_delta(bbuf_fine_delta),
      .seq_cor_valid(bbuf_cor_valid),
      .seq_cor_ctx(bbuf_cor_ctx),
      .seq_cor_sym(bbuf_cor_sym),
      .seq_cor_freq(bbuf_cor_freq),
      .seq_cor_slip(bbuf_cor_slip),
      .seq_abort_valid(bbuf_abort_valid),
      .seq_abort_ctx(bbuf_abort_ctx),
      .seq_wr_index(wr_index_q),
      .seq_ram_index(ram_index_q),
      .seq_room(room),
      .seq_agc_hit(steps_hit),
      .seq_agc_hit_id(steps_hit_id),
      .seq_issue(seq_issue),
      .seq_issue_addr(seq_issue_addr),
      .seq_issue_two(seq_issue_two),
      .seq_issue_hi(seq_issue_hi),
      .seq_issue_rel(seq_issue_rel),
      .seq_issue_first(seq_issue_first),
      .seq_issue_last_a(seq_issue_last_a),
      .seq_issue_last_b(seq_issue_last_b),
      .seq_issue_tag(seq_issue_tag),
      .seq_issue_freq(seq_issue_freq),
      .seq_win_start(seq_win_start),
      .seq_win_id(seq_win_id),
      .seq_win_mask(seq_win_mask),
      .seq_chain_mask(seq_chain_mask),
      .seq_done_valid(bbuf_done_valid),
      .seq_done_ctx(bbuf_done_ctx),
      .seq_done_nsym(bbuf_done_nsym),
      .seq_done_status(bbuf_done_status),
      .seq_done_flags(bbuf_done_flags),
      .seq_backlog(bbuf_backlog)
  );

  mch_bbuf_steps u_steps (
      .clk(clk),
      .rst_n(rst_n),
      .steps_wr_valid(bbuf_wr_valid),
      .steps_wr_time(bbuf_wr_time[MCH_BBUF_IDX_W-1:0]),
      .steps_wr_blank(bbuf_wr_blank),
      .steps_wr_index(wr_index_q),
      .steps_win_start(seq_win_start),
      .steps_win_id(seq_win_id),
      .steps_win_mask(seq_win_mask),
      .steps_chain_mask(seq_chain_mask),
      .steps_hit(steps_hit),
      .steps_hit_id(steps_hit_id)
  );

  // buffers
  wire ram_en = write_now | seq_issue;
  wire [MCH_BBUF_WAW-1:0] ram_addr = write_now ? waddr_q : seq_issue_addr;
  wire [MCH_CHAINS*MCH_BBUF_WORD_W-1:0] ram_rdata;

  genvar g;
  generate
    for (g = 0; g < MCH_CHAINS; g = g + 1) begin : g_chain
      mch_ram_sp #(
          .DEPTH(MCH_BBUF_WORDS),
          .WIDTH(MCH_BBUF_WORD_W),
          .AW(MCH_BBUF_WAW)
      ) u_ram (
          .clk(clk),
          .ram_en(ram_en),
          .ram_we(write_now),
          .ram_addr(ram_addr),
          .ram_wdata(wdata_q[g*MCH_BBUF_WORD_W+:MCH_BBUF_WORD_W]),
          .ram_rdata(ram_rdata[g*MCH_BBUF_WORD_W+:MCH_BBUF_WORD_W])
      );
    end
  endgenerate

  // read fields alongside the RAM latency
  reg [1:0] meta_valid_q;
  reg [1:0] meta_two_q;
  reg [1:0] meta_hi_q;
  reg [2*MCH_REL_W-1:0] meta_rel_q;
  reg [1:0] meta_first_q;
  reg [1:0] meta_last_a_q;
  reg [1:0] meta_last_b_q;
  reg [2*MCH_TAG_W-1:0] meta_tag_q;
  reg [2*MCH_PHASE_W-1:0] meta_freq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= 2'b00;
      meta_two_q <= 2'b00;
      meta_hi_q <= 2'b00;
      meta_rel_q <= {(2 * MCH_REL_W) {1'b0}};
      meta_first_q <= 2'b00;
      meta_last_a_q <= 2'b00;
      meta_last_b_q <= 2'b00;
      meta_tag_q <= {(2 * MCH_TAG_W) {1'b0}};
      meta_freq_q <= {(2 * MCH_PHASE_W) {1'b0}};
    end else begin
      meta_valid_q <= {meta_valid_q[0], seq_issue};
      meta_two_q <= {meta_two_q[0], seq_issue_two};
      meta_hi_q <= {meta_hi_q[0], seq_issue_hi};
      meta_rel_q <= {meta_rel_q[0+:MCH_REL_W], seq_issue_rel};
      meta_first_q <= {meta_first_q[0], seq_issue_first};
      meta_last_a_q <= {meta_last_a_q[0], seq_issue_last_a};
      meta_last_b_q <= {meta_last_b_q[0], seq_issue_last_b};
      meta_tag_q <= {meta_tag_q[0+:MCH_TAG_W], seq_issue_tag};
      meta_freq_q <= {meta_freq_q[0+:MCH_PHASE_W], seq_issue_freq};
    end
  end

  // queue entries from the returned word
  reg [DataW-1:0] data_a;
  reg [DataW-1:0] data_b;

  always @(*) begin
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin
      data_a[c*MCH_SAMPLE_W+:MCH_SAMPLE_W] = meta_hi_q[1]
          ? ram_rdata[c*MCH_BBUF_WORD_W+MCH_SAMPLE_W+:MCH_SAMPLE_W]
          : ram_rdata[c*MCH_BBUF_WORD_W+:MCH_SAMPLE_W];
      data_b[c*MCH_SAMPLE_W+:MCH_SAMPLE_W] = ram_rdata[c*MCH_BBUF_WORD_W+MCH_SAMPLE_W+:MCH_SAMPLE_W];
    end
  end

  wire [MCH_TAG_W-1:0] ret_tag = meta_tag_q[MCH_TAG_W+:MCH_TAG_W];
  wire [MCH_REL_W-1:0] ret_rel = meta_rel_q[MCH_REL_W+:MCH_REL_W];
  wire [MCH_PHASE_W-1:0] ret_freq = meta_freq_q[MCH_PHASE_W+:MCH_PHASE_W];
  wire [EntryW-1:0] entry_a = {
    ret_freq, ret_tag, meta_last_a_q[1], meta_first_q[1], ret_rel, data_a
  };
  wire [EntryW-1:0] entry_b = {ret_freq, ret_tag, meta_last_b_q[1], 1'b0, ret_rel + 1'b1, data_b};
  wire push_a = meta_valid_q[1];
  wire push_b = meta_valid_q[1] & meta_two_q[1];

  // output queue
  reg [EntryW-1:0] queue_q[0:MCH_BBUF_QUEUE_DEPTH-1];
  reg [MCH_BBUF_QUEUE_AW-1:0] wr_ptr_q;
  reg [MCH_BBUF_QUEUE_AW-1:0] rd_ptr_q;
  reg [CountW-1:0] count_q;

  wire pop = bbuf_rd_valid & bbuf_rd_ready;
  wire [CountW-1:0] pushes = {{(CountW - 1) {1'b0}}, push_a} + {{(CountW - 1) {1'b0}}, push_b};
  wire [CountW-1:0] inflight = {{(CountW - 1) {1'b0}}, meta_valid_q[0]}
                               + {{(CountW - 1) {1'b0}}, meta_valid_q[0] & meta_two_q[0]};
  wire [CountW:0] occupancy = {1'b0, count_q} + {1'b0, pushes} + {1'b0, inflight};

  assign room = (occupancy <= MCH_BBUF_ROOM_LIMIT[CountW:0]);

  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < MCH_BBUF_QUEUE_DEPTH; q = q + 1) begin
        queue_q[q] <= {EntryW{1'b0}};
      end
      wr_ptr_q <= {MCH_BBUF_QUEUE_AW{1'b0}};
      rd_ptr_q <= {MCH_BBUF_QUEUE_AW{1'b0}};
      count_q  <= {CountW{1'b0}};
    end else begin
      if (push_a) begin
        queue_q[wr_ptr_q] <= entry_a;
      end
      if (push_b) begin
        queue_q[wr_ptr_q+1'b1] <= entry_b;
      end
      wr_ptr_q <= wr_ptr_q + pushes[MCH_BBUF_QUEUE_AW-1:0];
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + pushes - {{(CountW - 1) {1'b0}}, pop};
    end
  end

  wire [EntryW-1:0] head = queue_q[rd_ptr_q];

  assign bbuf_rd_valid = (count_q != {CountW{1'b0}});
  assign bbuf_rd_data  = head[0+:DataW];
  assign bbuf_rd_rel   = head[DataW+:MCH_REL_W];
  assign bbuf_rd_first = head[DataW+MCH_REL_W];
  assign bbuf_rd_last  = head[DataW+MCH_REL_W+1];
  assign bbuf_rd_tag   = head[DataW+MCH_REL_W+2+:MCH_TAG_W];
  assign bbuf_rd_freq  = head[DataW+MCH_REL_W+2+MCH_TAG_W+:MCH_PHASE_W];

endmodule
