// Burst buffer reader, read skid and derotator as the core wires them, for the prover: a job
// handshake always finds the derotator's next copy empty, or taken in that cycle by the previous
// burst's SHORT window
module mch_formal_derot_top (
    clk,
    rst_n,
    wr_valid,
    wr_time,
    wr_data,
    wr_blank,
    job_valid,
    job_ctx,
    job_start,
    job_nlog2,
    job_cp,
    job_ndata,
    job_chains,
    job_wstart,
    job_doppler,
    job_ramp,
    job_frac,
    fine_valid,
    fine_ctx,
    fine_delta,
    cor_valid,
    cor_ctx,
    cor_sym,
    cor_freq,
    cor_slip,
    abort_valid,
    abort_ctx,
    out_ready
);

  `include "mch_all.vh"
  `include "mch_bbuf.vh"

  input wire clk;
  input wire rst_n;
  input wire wr_valid;
  input wire [MCH_TIME_W-1:0] wr_time;
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] wr_data;
  input wire [MCH_CHAINS-1:0] wr_blank;
  input wire job_valid;
  input wire [MCH_CTX_W-1:0] job_ctx;
  input wire [MCH_TIME_W-1:0] job_start;
  input wire [MCH_NLOG2_W-1:0] job_nlog2;
  input wire [MCH_CP_W-1:0] job_cp;
  input wire [MCH_SYM_W-1:0] job_ndata;
  input wire [MCH_CHAINS-1:0] job_chains;
  input wire [MCH_TIME_W-1:0] job_wstart;
  input wire [MCH_PHASE_W-1:0] job_doppler;
  input wire [MCH_RAMP_W-1:0] job_ramp;
  input wire [MCH_FRAC_W-1:0] job_frac;
  input wire fine_valid;
  input wire [MCH_CTX_W-1:0] fine_ctx;
  input wire [MCH_SHIFT_W-1:0] fine_delta;
  input wire cor_valid;
  input wire [MCH_CTX_W-1:0] cor_ctx;
  input wire [MCH_SYM_W-1:0] cor_sym;
  input wire [MCH_PHASE_W-1:0] cor_freq;
  input wire [MCH_DELTA_W-1:0] cor_slip;
  input wire abort_valid;
  input wire [MCH_CTX_W-1:0] abort_ctx;
  input wire out_ready;

  localparam integer DataW = MCH_CHAINS * MCH_SAMPLE_W;
  localparam integer SkidW = MCH_PHASE_W + DataW + MCH_REL_W + 2 + MCH_TAG_W;
  localparam integer SkidFirst = DataW + MCH_REL_W + 1;
  localparam integer SkidKind = DataW + MCH_REL_W + 2 + MCH_TAG_KIND_LSB;
  localparam integer QueueFirst = DataW + MCH_REL_W;
  localparam integer QueueKind = DataW + MCH_REL_W + 2 + MCH_TAG_KIND_LSB;
  localparam integer Chain = 16;
  localparam integer EntryBits = MCH_PHASE_W + MCH_TAG_W + 2 + MCH_REL_W + DataW;

  wire job_ready;
  wire rd_valid;
  wire rd_ready;
  wire [DataW-1:0] rd_data;
  wire [MCH_REL_W-1:0] rd_rel;
  wire rd_first;
  wire rd_last;
  wire [MCH_TAG_W-1:0] rd_tag;
  wire [MCH_PHASE_W-1:0] rd_freq;
  wire in_valid;
  wire in_ready;
  wire [DataW-1:0] in_data;
  wire [MCH_REL_W-1:0] in_rel;
  wire in_first;
  wire in_last;
  wire [MCH_TAG_W-1:0] in_tag;
  wire [MCH_PHASE_W-1:0] in_freq;

  /* verilator lint_off PINCONNECTEMPTY */
  mch_bbuf u_bbuf (
      .clk(clk),
      .rst_n(rst_n),
      .bbuf_wr_valid(wr_valid),
      .bbuf_wr_time(wr_time),
      .bbuf_wr_data(wr_data),
      .bbuf_wr_blank(wr_blank),
      .bbuf_job_valid(job_valid),
      .bbuf_job_ready(job_ready),
      .bbuf_job_ctx(job_ctx),
      .bbuf_job_start(job_start),
      .bbuf_job_nlog2(job_nlog2),
      .bbuf_job_cp(job_cp),
      .bbuf_job_ndata(job_ndata),
      .bbuf_job_chains(job_chains),
      .bbuf_job_wstart(job_wstart),
      .bbuf_fine_valid(fine_valid),
      .bbuf_fine_ctx(fine_ctx),
      .bbuf_fine_delta(fine_delta),
      .bbuf_cor_valid(cor_valid),
      .bbuf_cor_ctx(cor_ctx),
      .bbuf_cor_sym(cor_sym),
      .bbuf_cor_freq(cor_freq),
      .bbuf_cor_slip(cor_slip),
      .bbuf_abort_valid(abort_valid),
      .bbuf_abort_ctx(abort_ctx),
      .bbuf_rd_valid(rd_valid),
      .bbuf_rd_ready(rd_ready),
      .bbuf_rd_data(rd_data),
      .bbuf_rd_rel(rd_rel),
      .bbuf_rd_first(rd_first),
      .bbuf_rd_last(rd_last),
      .bbuf_rd_tag(rd_tag),
      .bbuf_rd_freq(rd_freq),
      .bbuf_done_valid(),
      .bbuf_done_ctx(),
      .bbuf_done_nsym(),
      .bbuf_done_status(),
      .bbuf_done_flags(),
      .bbuf_backlog()
  );

  mch_skid #(
      .WIDTH(SkidW)
  ) u_read_skid (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid(rd_valid),
      .skid_in_ready(rd_ready),
      .skid_in_data({rd_freq, rd_tag, rd_first, rd_last, rd_rel, rd_data}),
      .skid_out_valid(in_valid),
      .skid_out_ready(in_ready),
      .skid_out_data({in_freq, in_tag, in_first, in_last, in_rel, in_data})
  );

  wire job_take = job_valid & job_ready;

  mch_derot u_derot (
      .clk(clk),
      .rst_n(rst_n),
      .derot_in_valid(in_valid),
      .derot_in_ready(in_ready),
      .derot_in_data(in_data),
      .derot_in_rel(in_rel),
      .derot_in_first(in_first),
      .derot_in_last(in_last),
      .derot_in_tag(in_tag),
      .derot_in_freq(in_freq),
      .derot_job_valid(job_take),
      .derot_job_ctx(job_ctx),
      .derot_job_doppler(job_doppler),
      .derot_job_ramp(job_ramp),
      .derot_job_nlog2(job_nlog2),
      .derot_job_frac(job_frac),
      .derot_out_valid(),
      .derot_out_ready(out_ready),
      .derot_out_data(),
      .derot_out_first(),
      .derot_out_last(),
      .derot_out_tag()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // beats issued by the reader and not yet taken by the derotator, oldest first
  wire skid_out = u_read_skid.out_valid_q;
  wire skid_spare = u_read_skid.spare_valid_q;
  wire [1:0] meta_valid = u_bbuf.meta_valid_q;
  wire [1:0] meta_two = u_bbuf.meta_two_q;
  wire [4:0] skid_count = {4'd0, skid_out} + {4'd0, skid_spare};
  wire [4:0] queue_count = {1'b0, u_bbuf.count_q};
  wire [4:0] meta1_count = meta_valid[1] ? (meta_two[1] ? 5'd2 : 5'd1) : 5'd0;
  wire [4:0] meta0_count = meta_valid[0] ? (meta_two[0] ? 5'd2 : 5'd1) : 5'd0;
  wire [4:0] in_flight = skid_count + queue_count + meta1_count + meta0_count;
  wire accept = in_valid & in_ready;
  wire issue = u_bbuf.seq_issue;
  wire [1:0] issue_count = u_bbuf.seq_issue_two ? 2'd2 : 2'd1;

  function short_first_tag;
    input first;
    input [MCH_KIND_W-1:0] kind;
    begin
      short_first_tag = first && (kind == MCH_KIND_SHORT);
    end
  endfunction

  // short_first[p]: the beat at place p of the chain is the first beat of a SHORT window
  reg [Chain-1:0] short_first;
  reg [MCH_BBUF_QUEUE_AW-1:0] queue_index;
  reg [EntryBits-1:0] queue_entry;
  integer p;
  integer place;

  always @(*) begin
    short_first = {Chain{1'b0}};
    queue_index = {MCH_BBUF_QUEUE_AW{1'b0}};
    queue_entry = {EntryBits{1'b0}};
    place = 0;
    if (skid_out) begin
      short_first[place] = short_first_tag(u_read_skid.out_data_q[SkidFirst],
                                           u_read_skid.out_data_q[SkidKind+:MCH_KIND_W]);
      place = place + 1;
    end
    if (skid_spare) begin
      short_first[place] = short_first_tag(u_read_skid.spare_data_q[SkidFirst],
                                           u_read_skid.spare_data_q[SkidKind+:MCH_KIND_W]);
      place = place + 1;
    end
    for (p = 0; p < MCH_BBUF_QUEUE_DEPTH; p = p + 1) begin
      if (p < u_bbuf.count_q) begin
        queue_index = u_bbuf.rd_ptr_q + p[MCH_BBUF_QUEUE_AW-1:0];
        queue_entry = u_bbuf.queue_q[queue_index];
        short_first[place] = short_first_tag(queue_entry[QueueFirst], queue_entry[QueueKind+:MCH_KIND_W]);
        place = place + 1;
      end
    end
    if (meta_valid[1]) begin
      short_first[place] = short_first_tag(u_bbuf.meta_first_q[1],
                                           u_bbuf.meta_tag_q[MCH_TAG_W+MCH_TAG_KIND_LSB+:MCH_KIND_W]);
      place = place + (meta_two[1] ? 2 : 1);
    end
    if (meta_valid[0]) begin
      short_first[place] = short_first_tag(u_bbuf.meta_first_q[0],
                                           u_bbuf.meta_tag_q[MCH_TAG_KIND_LSB+:MCH_KIND_W]);
    end
  end

  // ghost: whether the newest job's first beat still waits for the derotator, the beats ahead of
  // it and the beats of its burst issued so far (saturating)
  reg wait_q;
  reg [4:0] ahead_q;
  reg [13:0] issued_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
      ahead_q <= 5'd0;
      issued_q <= 14'd0;
    end else if (job_take) begin
      wait_q <= 1'b1;
      ahead_q <= in_flight - {4'd0, accept};
      issued_q <= 14'd0;
    end else begin
      if (issue && issued_q < 14'd8000) begin
        issued_q <= issued_q + {12'd0, issue_count};
      end
      if (accept && wait_q) begin
        if (ahead_q != 5'd0) begin
          ahead_q <= ahead_q - 5'd1;
        end else begin
          wait_q <= 1'b0;
        end
      end
    end
  end

  wire [2:0] state = u_bbuf.u_seq.state_q;
  wire [MCH_BBUF_DSYM_W-1:0] k = u_bbuf.u_seq.k_q;
  wire [MCH_NLOG2_MAX+1:0] n = u_bbuf.u_seq.n_q;
  wire [MCH_NLOG2_MAX+1:0] remain = u_bbuf.u_seq.remain_q;
  wire [MCH_KIND_W-1:0] kind = u_bbuf.u_seq.kind_q;
  wire [MCH_NLOG2_W-1:0] rec_nlog2 = u_bbuf.u_seq.rec_nlog2;
  wire next_valid = u_derot.next_valid_q;
  wire burst_s1 = u_derot.burst_s1;

  // Rules of the neighbours: reset in the first cycle, and a job only for a legal descriptor,
  // whose size is 256 to 4,096 (asserted in simulation by mch_formal_bbuf_chk).
  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (job_valid) begin
      assume (job_nlog2 >= MCH_NLOG2_MIN && job_nlog2 <= MCH_NLOG2_MAX);
    end
  end

  always @(*) begin
    if (rst_n && !init_q) begin
      // one job waits at most, and a SHORT window's first beat finds its own job
      if (job_take) begin
        assert (!next_valid || burst_s1);
      end

      // strengthening invariants
      assert (!skid_spare || skid_out);
      assert (u_bbuf.wr_ptr_q == u_bbuf.rd_ptr_q + u_bbuf.count_q[MCH_BBUF_QUEUE_AW-1:0]);
      assert ({1'b0, queue_count} + meta1_count + meta0_count <= MCH_BBUF_QUEUE_DEPTH);
      assert (!wait_q || ({9'd0, ahead_q} + issued_q == {9'd0, in_flight}));
      assert (!wait_q || state != MCH_BBUF_ST_IDLE);
      assert (!wait_q || next_valid);
      assert (!wait_q || !burst_s1);
      assert (wait_q || next_valid == burst_s1);
      for (p = 0; p < Chain; p = p + 1) begin
        if (p < in_flight && short_first[p]) begin
          assert (wait_q && issued_q != 14'd0 && p == ahead_q);
        end
      end
      if (wait_q && issued_q != 14'd0) begin
        assert (short_first[ahead_q]);
      end
      assert (state != 3'd7);
      if (state == MCH_BBUF_ST_CTX2 || state == MCH_BBUF_ST_SETUP || state == MCH_BBUF_ST_PLACE ||
          state == MCH_BBUF_ST_READ) begin
        assert (u_bbuf.u_seq.last_k_q <= 16'd4097 && k <= u_bbuf.u_seq.last_k_q);
      end
      if (state == MCH_BBUF_ST_PLACE || state == MCH_BBUF_ST_READ) begin
        assert (u_bbuf.u_seq.final_q == (k == u_bbuf.u_seq.last_k_q));
      end
      assert (!(state != MCH_BBUF_ST_IDLE && k == 0 && issued_q == 14'd0) || wait_q);
      if (state == MCH_BBUF_ST_CTX0 || state == MCH_BBUF_ST_CTX1) begin
        assert (rec_nlog2 >= MCH_NLOG2_MIN && rec_nlog2 <= MCH_NLOG2_MAX);
      end
      if (state != MCH_BBUF_ST_IDLE && state != MCH_BBUF_ST_CTX0 && state != MCH_BBUF_ST_CTX1) begin
        assert (n >= (1 << MCH_NLOG2_MIN) && n <= (1 << MCH_NLOG2_MAX));
      end
      if (state == MCH_BBUF_ST_CTX0 || state == MCH_BBUF_ST_CTX1 || state == MCH_BBUF_ST_CTX2) begin
        assert (k == 0 && issued_q == 14'd0);
      end
      if ((state == MCH_BBUF_ST_SETUP || state == MCH_BBUF_ST_PLACE) && k == 0) begin
        assert (issued_q == 14'd0);
      end
      if (state == MCH_BBUF_ST_PLACE || state == MCH_BBUF_ST_READ) begin
        assert ((kind == MCH_KIND_SHORT) == (k == 0));
      end
      if (state == MCH_BBUF_ST_READ && k == 0) begin
        assert (kind == MCH_KIND_SHORT && remain != 0 && remain <= n && issued_q == n - remain);
      end
      if (state != MCH_BBUF_ST_IDLE && k != 0) begin
        assert (issued_q >= 14'd256);
      end
    end
  end

endmodule
