// Window sequencer of the burst buffer. It takes one read job at a time, reads the burst's
// context and walks its windows, issuing one RAM word read per read slot. Window m takes the
// correction record of window m - D (fine shift, slip, frequency step) and waits for it between
// windows; aborts, overflow and gain-step hits are folded into the window being read.
module mch_bbuf_seq (
    clk,
    rst_n,
    seq_rslot,
    seq_job_valid,
    seq_job_ready,
    seq_job_ctx,
    seq_job_start,
    seq_job_nlog2,
    seq_job_cp,
    seq_job_ndata,
    seq_job_chains,
    seq_job_wstart,
    seq_fine_valid,
    seq_fine_ctx,
    seq_fine_delta,
    seq_cor_valid,
    seq_cor_ctx,
    seq_cor_sym,
    seq_cor_freq,
    seq_cor_slip,
    seq_abort_valid,
    seq_abort_ctx,
    seq_wr_index,
    seq_ram_index,
    seq_room,
    seq_agc_hit,
    seq_agc_hit_id,
    seq_issue,
    seq_issue_addr,
    seq_issue_two,
    seq_issue_hi,
    seq_issue_rel,
    seq_issue_first,
    seq_issue_last_a,
    seq_issue_last_b,
    seq_issue_tag,
    seq_issue_freq,
    seq_win_start,
    seq_win_id,
    seq_win_mask,
    seq_chain_mask,
    seq_done_valid,
    seq_done_ctx,
    seq_done_nsym,
    seq_done_status,
    seq_done_flags,
    seq_backlog
);

  `include "mch_all.vh"
  `include "mch_bbuf.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_rslot;
  input wire seq_job_valid;
  output wire seq_job_ready;
  input wire [MCH_CTX_W-1:0] seq_job_ctx;
  // Indexes are kept modulo 2^32.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCH_TIME_W-1:0] seq_job_start;
  input wire [MCH_NLOG2_W-1:0] seq_job_nlog2;
  input wire [MCH_CP_W-1:0] seq_job_cp;
  input wire [MCH_SYM_W-1:0] seq_job_ndata;
  input wire [MCH_CHAINS-1:0] seq_job_chains;
  input wire [MCH_TIME_W-1:0] seq_job_wstart;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire seq_fine_valid;
  input wire [MCH_CTX_W-1:0] seq_fine_ctx;
  input wire [MCH_SHIFT_W-1:0] seq_fine_delta;
  input wire seq_cor_valid;
  input wire [MCH_CTX_W-1:0] seq_cor_ctx;
  // Records arrive in symbol order; the index is checked by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCH_SYM_W-1:0] seq_cor_sym;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MCH_PHASE_W-1:0] seq_cor_freq;
  input wire [MCH_DELTA_W-1:0] seq_cor_slip;
  input wire seq_abort_valid;
  input wire [MCH_CTX_W-1:0] seq_abort_ctx;
  input wire [MCH_BBUF_IDX_W-1:0] seq_wr_index;
  input wire [MCH_BBUF_IDX_W-1:0] seq_ram_index;
  input wire seq_room;
  input wire seq_agc_hit;
  input wire seq_agc_hit_id;
  output wire seq_issue;
  output wire [MCH_BBUF_WAW-1:0] seq_issue_addr;
  output wire seq_issue_two;
  output wire seq_issue_hi;
  output wire [MCH_REL_W-1:0] seq_issue_rel;
  output wire seq_issue_first;
  output wire seq_issue_last_a;
  output wire seq_issue_last_b;
  output wire [MCH_TAG_W-1:0] seq_issue_tag;
  output wire [MCH_PHASE_W-1:0] seq_issue_freq;
  output wire [MCH_BBUF_IDX_W-1:0] seq_win_start;
  output wire seq_win_id;
  output wire [MCH_BBUF_IDX_W-1:0] seq_win_mask;
  output wire [MCH_CHAINS-1:0] seq_chain_mask;
  output wire seq_done_valid;
  output wire [MCH_CTX_W-1:0] seq_done_ctx;
  output wire [MCH_SYM_W-1:0] seq_done_nsym;
  output wire [MCH_STATUS_W-1:0] seq_done_status;
  output wire [MCH_FLAGS_W-1:0] seq_done_flags;
  output wire [MCH_BUF_AW:0] seq_backlog;

  localparam integer NW = MCH_NLOG2_MAX + 2;
  localparam integer RecW = MCH_PHASE_W + MCH_DELTA_W;
  localparam integer HalfW = MCH_BBUF_IDX_W / 2;

  // burst registers
  reg [MCH_BBUF_ST_W-1:0] state_q;
  reg [MCH_CTX_W-1:0] ctx_q;
  reg [MCH_BBUF_IDX_W-1:0] start_q;
  reg [MCH_BBUF_IDX_W-1:0] rel0_q;
  reg [MCH_NLOG2_W-1:0] nlog2_q;
  reg [NW-1:0] n_q;
  reg [MCH_BBUF_IDX_W-1:0] ws_q;
  reg [MCH_BBUF_PEND_W-1:0] neg_cp_q;
  reg [NW-1:0] npcp_q;
  reg [MCH_BBUF_DSYM_W-1:0] last_k_q;
  reg [MCH_BBUF_DSYM_W-1:0] fine_k_q;
  reg [MCH_CHAINS-1:0] mask_q;
  reg [MCH_BBUF_IDX_W-1:0] win_mask_q;

  // window registers
  reg [MCH_BBUF_DSYM_W-1:0] k_q;
  reg [MCH_KIND_W-1:0] kind_q;
  reg [MCH_SYM_W-1:0] sym_q;
  reg final_q;
  reg [MCH_BBUF_IDX_W-1:0] win_start_q;
  reg [MCH_BBUF_IDX_W-1:0] win_rel_q;
  reg [MCH_BBUF_IDX_W-1:0] next_nom_q;
  reg [MCH_BBUF_IDX_W-1:0] next_rel_q;
  reg [MCH_BBUF_IDX_W-1:0] pos_q;
  reg [MCH_REL_W-1:0] rel_pos_q;
  reg [NW-1:0] remain_q;
  reg win_id_q;
  reg win_lost_q;
  reg win_agc_q;
  reg abort_q;
  reg win_term_q;
  reg [1:0] setup_age_q;
  reg [MCH_BBUF_IDX_W-1:0] win_last_q;
  reg [MCH_BBUF_IDX_W-1:0] full_diff_q;
  reg [MCH_SHIFT_W-1:0] shift_sum_q;
  reg [MCH_BBUF_PEND_W-1:0] shift_q;
  reg [MCH_PHASE_W-1:0] win_freq_q;
  reg setup_lost_q;
  reg [MCH_BBUF_IDX_W-1:0] base_pos_q;
  reg [MCH_BBUF_IDX_W-1:0] base_rel_q;
  reg [HalfW-1:0] base_pos_inc_q;
  reg [HalfW-1:0] base_pos_dec_q;
  reg [HalfW-1:0] base_rel_inc_q;
  reg [HalfW-1:0] base_rel_dec_q;

  // correction records and aborts, registered on arrival
  reg fine_valid_q;
  reg [MCH_CTX_W-1:0] fine_ctx_q;
  reg [MCH_SHIFT_W-1:0] fine_delta_q;
  reg cor_valid_q;
  reg [MCH_CTX_W-1:0] cor_ctx_q;
  reg [RecW-1:0] cor_data_q;
  reg abort_valid_q;
  reg [MCH_CTX_W-1:0] abort_ctx_q;

  // records held for the burst: the FULL window's and a queue of DATA windows'
  reg fine_have_q;
  reg [MCH_SHIFT_W-1:0] fine_shift_q;
  reg [RecW-1:0] rec_mem[0:MCH_BBUF_REC_DEPTH-1];
  reg [MCH_BBUF_REC_AW-1:0] rec_wr_q;
  reg [MCH_BBUF_REC_AW-1:0] rec_rd_q;
  reg [MCH_BBUF_REC_AW:0] rec_count_q;

  // burst results
  reg [MCH_SYM_W-1:0] nsym_q;
  reg [MCH_STATUS_W-1:0] status_q;
  reg [MCH_FLAGS_W-1:0] flags_q;
  reg done_valid_q;

  // position checks, one cycle behind the position
  reg [MCH_BBUF_IDX_W-1:0] lost_diff_q;
  reg [MCH_BUF_AW:0] backlog_q;
  reg [MCH_BBUF_IDX_W-1:0] avail_diff_q;

  // the record fields that come with the job, registered at the job handshake
  reg [MCH_NLOG2_W-1:0] rec_nlog2;
  reg [MCH_CHAINS-1:0] rec_chains;
  reg [MCH_CP_W-1:0] rec_cp;
  reg [MCH_BBUF_IDX_W-1:0] rec_ws;
  reg [MCH_SYM_W-1:0] rec_ndata_q;
  wire [MCH_BBUF_DSYM_W-1:0] rec_ndata = {{(MCH_BBUF_DSYM_W - MCH_SYM_W) {1'b0}}, rec_ndata_q};

  always @(posedge clk) begin
    if (seq_job_valid & seq_job_ready) begin
      rec_nlog2 <= seq_job_nlog2;
      rec_chains <= seq_job_chains;
      rec_cp <= seq_job_cp;
      rec_ws <= seq_job_wstart[MCH_BBUF_IDX_W-1:0];
      rec_ndata_q <= seq_job_ndata;
    end
  end

  wire [NW-1:0] rec_n = {{(NW - 1) {1'b0}}, 1'b1} << rec_nlog2;

  // job, shift and abort matching
  wire job_take = seq_job_valid & seq_job_ready;
  wire active = (state_q != MCH_BBUF_ST_IDLE);
  wire fine_hit = fine_valid_q & active & (fine_ctx_q == ctx_q);
  wire cor_own = cor_valid_q & active & (cor_ctx_q == ctx_q);
  wire rec_full = (rec_count_q == MCH_BBUF_REC_DEPTH[MCH_BBUF_REC_AW:0]);
  wire cor_hit = cor_own & ~rec_full;
  // A full queue would drop a record; the bound checker asserts that it never happens.
  /* verilator lint_off UNUSEDSIGNAL */
  wire cor_drop_full = cor_own & rec_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire abort_hit;

  // the record of the window being fixed
  wire need_fine = (k_q == fine_k_q);
  wire need_cor = (k_q > fine_k_q);
  wire rec_ready = need_fine ? fine_have_q : (need_cor ? (rec_count_q != 0) : 1'b1);
  wire [RecW-1:0] rec_head = rec_mem[rec_rd_q];
  wire [MCH_PHASE_W-1:0] rec_freq = rec_head[MCH_DELTA_W+:MCH_PHASE_W];
  wire [MCH_DELTA_W-1:0] rec_slip = rec_head[0+:MCH_DELTA_W];
  wire [MCH_BBUF_PEND_W-1:0] rec_shift = need_fine ?
      {{(MCH_BBUF_PEND_W - MCH_SHIFT_W) {fine_shift_q[MCH_SHIFT_W-1]}}, fine_shift_q} :
      (need_cor ? {{(MCH_BBUF_PEND_W - MCH_DELTA_W) {rec_slip[MCH_DELTA_W-1]}}, rec_slip} :
      {MCH_BBUF_PEND_W{1'b0}});

  // shift clamp at -CP
  wire clamp_low = $signed(rec_shift) < $signed(neg_cp_q);
  wire [MCH_BBUF_PEND_W-1:0] shift_now = clamp_low ? neg_cp_q : rec_shift;
  wire first_window = (k_q == {MCH_BBUF_DSYM_W{1'b0}});
  wire [MCH_BBUF_IDX_W-1:0] base_pos_d = first_window ? start_q : next_nom_q;
  wire [MCH_BBUF_IDX_W-1:0] base_rel_d = first_window ? rel0_q : next_rel_q;

  // position checks
  wire lost_now = ~lost_diff_q[MCH_BBUF_IDX_W-1] & (lost_diff_q > MCH_BBUF_LOST_LIMIT)
                  & setup_age_q[1];
  wire avail_now = ~avail_diff_q[MCH_BBUF_IDX_W-1] & (avail_diff_q != {MCH_BBUF_IDX_W{1'b0}});
  wire full_now = ~full_diff_q[MCH_BBUF_IDX_W-1] & (full_diff_q != {MCH_BBUF_IDX_W{1'b0}});
  wire settled = (setup_age_q == 2'd3);

  // fixing the next window: with its record, or at once when it is lost or terminates the burst
  wire fix_now = (state_q == MCH_BBUF_ST_SETUP) & seq_rslot & (rec_ready | abort_q | lost_now);
  wire fix_with_rec = fix_now & rec_ready;
  wire rec_pop = fix_with_rec & need_cor;
  wire fine_use = fix_with_rec & need_fine;
  wire agc_match = seq_agc_hit & (seq_agc_hit_id == win_id_q);

  // read issue
  wire in_read = (state_q == MCH_BBUF_ST_READ);
  wire backlog_live = in_read | ((state_q == MCH_BBUF_ST_SETUP) & (k_q != {MCH_BBUF_DSYM_W{1'b0}}));
  wire first_issue = (remain_q == n_q);
  wire term_now = win_term_q | (first_issue & abort_q);
  wire bad_now = win_lost_q | lost_now | term_now;
  wire data_ok = first_issue ? full_now : avail_now;
  wire issue = seq_rslot & in_read & (bad_now | data_ok) & seq_room & (settled | ~first_issue);
  wire two = ~pos_q[0] & (remain_q > {{(NW - 1) {1'b0}}, 1'b1});
  wire [NW-1:0] count = two ? {{(NW - 2) {1'b0}}, 2'd2} : {{(NW - 1) {1'b0}}, 1'b1};
  wire [MCH_BBUF_IDX_W-1:0] count_ext = {{(MCH_BBUF_IDX_W - NW) {1'b0}}, count};
  wire win_end = issue & (remain_q == count);
  wire burst_end = win_end & (final_q | bad_now);
  wire agc_final = win_agc_q | agc_match;

  // an abort in the cycle of the burst's last read is too late
  assign abort_hit = abort_valid_q & ~burst_end & active & (abort_ctx_q == ctx_q);

  // sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MCH_BBUF_ST_IDLE;
      ctx_q <= {MCH_CTX_W{1'b0}};
      start_q <= {MCH_BBUF_IDX_W{1'b0}};
      rel0_q <= {MCH_BBUF_IDX_W{1'b0}};
      nlog2_q <= MCH_NLOG2_MIN[MCH_NLOG2_W-1:0];
      n_q <= {NW{1'b0}};
      ws_q <= {MCH_BBUF_IDX_W{1'b0}};
      neg_cp_q <= {MCH_BBUF_PEND_W{1'b0}};
      npcp_q <= {NW{1'b0}};
      last_k_q <= {MCH_BBUF_DSYM_W{1'b0}};
      mask_q <= {MCH_CHAINS{1'b0}};
      win_mask_q <= {MCH_BBUF_IDX_W{1'b0}};
      k_q <= {MCH_BBUF_DSYM_W{1'b0}};
      kind_q <= MCH_KIND_SHORT;
      sym_q <= {MCH_SYM_W{1'b0}};
      final_q <= 1'b0;
      win_start_q <= {MCH_BBUF_IDX_W{1'b0}};
      win_rel_q <= {MCH_BBUF_IDX_W{1'b0}};
      pos_q <= {MCH_BBUF_IDX_W{1'b0}};
      rel_pos_q <= {MCH_REL_W{1'b0}};
      remain_q <= {NW{1'b0}};
      win_id_q <= 1'b0;
      win_lost_q <= 1'b0;
      win_agc_q <= 1'b0;
      abort_q <= 1'b0;
      win_term_q <= 1'b0;
      setup_age_q <= 2'd0;
      shift_sum_q <= {MCH_SHIFT_W{1'b0}};
      shift_q <= {MCH_BBUF_PEND_W{1'b0}};
      win_freq_q <= {MCH_PHASE_W{1'b0}};
      setup_lost_q <= 1'b0;
      fine_k_q <= {MCH_BBUF_DSYM_W{1'b0}};
      base_pos_q <= {MCH_BBUF_IDX_W{1'b0}};
      base_rel_q <= {MCH_BBUF_IDX_W{1'b0}};
      base_pos_inc_q <= {HalfW{1'b0}};
      base_pos_dec_q <= {HalfW{1'b0}};
      base_rel_inc_q <= {HalfW{1'b0}};
      base_rel_dec_q <= {HalfW{1'b0}};
      nsym_q <= {MCH_SYM_W{1'b0}};
      status_q <= MCH_STATUS_OK;
      flags_q <= {MCH_FLAGS_W{1'b0}};
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= 1'b0;

      // abort
      if (job_take) begin
        abort_q <= 1'b0;
      end else if (abort_hit) begin
        abort_q <= 1'b1;
      end
      if (setup_age_q != 2'd3) begin
        setup_age_q <= setup_age_q + 1'b1;
      end
      if (job_take) begin
        status_q <= MCH_STATUS_OK;
      end else if (in_read && seq_rslot && status_q == MCH_STATUS_OK) begin
        if (issue && term_now) begin
          status_q <= MCH_STATUS_ABORT;
        end else if ((lost_now || win_lost_q) && !term_now) begin
          status_q <= MCH_STATUS_OVERFLOW;
        end
      end

      case (state_q)
        MCH_BBUF_ST_IDLE: begin
          if (job_take) begin
            ctx_q <= seq_job_ctx;
            start_q <= seq_job_start[MCH_BBUF_IDX_W-1:0];
            nsym_q <= {MCH_SYM_W{1'b0}};
            flags_q <= {MCH_FLAGS_W{1'b0}};
            shift_sum_q <= {MCH_SHIFT_W{1'b0}};
            k_q <= {MCH_BBUF_DSYM_W{1'b0}};
            state_q <= MCH_BBUF_ST_CTX0;
          end
        end

        MCH_BBUF_ST_CTX0: begin
          state_q <= MCH_BBUF_ST_CTX1;
        end

        MCH_BBUF_ST_CTX1: begin
          nlog2_q <= rec_nlog2;
          n_q <= rec_n;
          npcp_q <= rec_n + {{(NW - MCH_CP_W) {1'b0}}, rec_cp};
          last_k_q <= rec_ndata + 1'b1;
          fine_k_q <= {{(MCH_BBUF_DSYM_W - MCH_FB_DELAY_W) {1'b0}}, fb_delay(rec_nlog2)} + 1'b1;
          mask_q <= rec_chains;
          win_mask_q <= ~({{(MCH_BBUF_IDX_W - NW) {1'b0}}, rec_n} - 1'b1);
          ws_q <= rec_ws;
          neg_cp_q <= {MCH_BBUF_PEND_W{1'b0}} - {{(MCH_BBUF_PEND_W - MCH_CP_W) {1'b0}}, rec_cp};
          state_q <= MCH_BBUF_ST_CTX2;
        end

        MCH_BBUF_ST_CTX2: begin
          rel0_q  <= start_q - ws_q;
          state_q <= MCH_BBUF_ST_SETUP;
        end

        MCH_BBUF_ST_SETUP: begin
          if (fix_now) begin
            shift_q <= rec_ready ? shift_now : {MCH_BBUF_PEND_W{1'b0}};
            win_freq_q <= (rec_ready && need_cor) ? rec_freq : {MCH_PHASE_W{1'b0}};
            setup_lost_q <= ~rec_ready & ~abort_q;
            base_pos_q <= base_pos_d;
            base_rel_q <= base_rel_d;
            base_pos_inc_q <= base_pos_d[MCH_BBUF_IDX_W-1:HalfW] + 1'b1;
            base_pos_dec_q <= base_pos_d[MCH_BBUF_IDX_W-1:HalfW] - 1'b1;
            base_rel_inc_q <= base_rel_d[MCH_BBUF_IDX_W-1:HalfW] + 1'b1;
            base_rel_dec_q <= base_rel_d[MCH_BBUF_IDX_W-1:HalfW] - 1'b1;
            shift_sum_q <= shift_sum_q + (rec_ready ? shift_now[MCH_SHIFT_W-1:0] : {MCH_SHIFT_W{1'b0}});
            final_q <= (k_q == last_k_q);
            kind_q <= (k_q == 0) ? MCH_KIND_SHORT : ((k_q == 1) ? MCH_KIND_FULL : MCH_KIND_DATA);
            sym_q <= k_q[MCH_SYM_W-1:0] - {{(MCH_SYM_W - 2) {1'b0}}, 2'd2};
            setup_age_q <= 2'd0;
            state_q <= MCH_BBUF_ST_PLACE;
          end
        end

        MCH_BBUF_ST_PLACE: begin
          win_start_q <= place(base_pos_q, base_pos_inc_q, base_pos_dec_q, shift_q);
          pos_q <= place(base_pos_q, base_pos_inc_q, base_pos_dec_q, shift_q);
          win_rel_q <= place(base_rel_q, base_rel_inc_q, base_rel_dec_q, shift_q);
          rel_pos_q <= place(base_rel_q, base_rel_inc_q, base_rel_dec_q, shift_q);
          remain_q <= n_q;
          win_id_q <= ~win_id_q;
          win_lost_q <= setup_lost_q;
          win_agc_q <= 1'b0;
          win_term_q <= 1'b0;
          state_q <= MCH_BBUF_ST_READ;
        end

        MCH_BBUF_ST_READ: begin
          if (seq_rslot) begin
            win_lost_q <= win_lost_q | lost_now;
          end
          win_agc_q <= agc_final;
          if (issue) begin
            win_term_q <= term_now;
            pos_q <= pos_q + count_ext;
            rel_pos_q <= rel_pos_q + count_ext;
            remain_q <= remain_q - count;
          end
          if (win_end) begin
            k_q <= k_q + 1'b1;
            if (kind_q == MCH_KIND_DATA && !bad_now) begin
              nsym_q <= nsym_q + 1'b1;
            end
            if (agc_final) begin
              flags_q[MCH_FLAG_AGC_STEP] <= 1'b1;
              if (kind_q == MCH_KIND_SHORT) begin
                flags_q[MCH_FLAG_AGC_SHORT_DROP] <= 1'b1;
              end
              if (kind_q == MCH_KIND_FULL) begin
                flags_q[MCH_FLAG_AGC_FULL_INVALID] <= 1'b1;
              end
            end
            if (burst_end) begin
              done_valid_q <= 1'b1;
              state_q <= MCH_BBUF_ST_IDLE;
            end else begin
              state_q <= MCH_BBUF_ST_SETUP;
            end
          end
        end

        default: begin
          state_q <= MCH_BBUF_ST_IDLE;
        end
      endcase
    end
  end

  // requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_valid_q <= 1'b0;
      fine_ctx_q <= {MCH_CTX_W{1'b0}};
      fine_delta_q <= {MCH_SHIFT_W{1'b0}};
      cor_valid_q <= 1'b0;
      cor_ctx_q <= {MCH_CTX_W{1'b0}};
      cor_data_q <= {RecW{1'b0}};
      abort_valid_q <= 1'b0;
      abort_ctx_q <= {MCH_CTX_W{1'b0}};
    end else begin
      fine_valid_q <= seq_fine_valid;
      fine_ctx_q <= seq_fine_ctx;
      fine_delta_q <= seq_fine_delta;
      cor_valid_q <= seq_cor_valid;
      cor_ctx_q <= seq_cor_ctx;
      cor_data_q <= {seq_cor_freq, seq_cor_slip};
      abort_valid_q <= seq_abort_valid;
      abort_ctx_q <= seq_abort_ctx;
    end
  end

  // records of the burst being read; a new job starts with none
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_have_q <= 1'b0;
      fine_shift_q <= {MCH_SHIFT_W{1'b0}};
      rec_wr_q <= {MCH_BBUF_REC_AW{1'b0}};
      rec_rd_q <= {MCH_BBUF_REC_AW{1'b0}};
      rec_count_q <= {(MCH_BBUF_REC_AW + 1) {1'b0}};
    end else if (job_take) begin
      fine_have_q <= 1'b0;
      rec_wr_q <= {MCH_BBUF_REC_AW{1'b0}};
      rec_rd_q <= {MCH_BBUF_REC_AW{1'b0}};
      rec_count_q <= {(MCH_BBUF_REC_AW + 1) {1'b0}};
    end else begin
      if (fine_hit) begin
        fine_have_q  <= 1'b1;
        fine_shift_q <= fine_delta_q;
      end else if (fine_use) begin
        fine_have_q <= 1'b0;
      end
      if (cor_hit) begin
        rec_wr_q <= rec_wr_q + 1'b1;
      end
      if (rec_pop) begin
        rec_rd_q <= rec_rd_q + 1'b1;
      end
      rec_count_q <= rec_count_q + {{MCH_BBUF_REC_AW{1'b0}}, cor_hit} -
          {{MCH_BBUF_REC_AW{1'b0}}, rec_pop};
    end
  end

  always @(posedge clk) begin
    if (cor_hit) begin
      rec_mem[rec_wr_q] <= cor_data_q;
    end
  end

  // Window start: the base plus the sign-extended shift, added in the low half only. The high
  // half takes the base, its increment or its decrement, all ready from the fixing slot.
  function [MCH_BBUF_IDX_W-1:0] place;
    input [MCH_BBUF_IDX_W-1:0] base;
    input [HalfW-1:0] base_inc;
    input [HalfW-1:0] base_dec;
    input [MCH_BBUF_PEND_W-1:0] shift;
    reg [HalfW:0] low;
    reg negative;
    begin
      low = {1'b0, base[HalfW-1:0]} + {1'b0, shift};
      negative = shift[MCH_BBUF_PEND_W-1];
      case ({
        negative, low[HalfW]
      })
        2'b01:   place = {base_inc, low[HalfW-1:0]};
        2'b10:   place = {base_dec, low[HalfW-1:0]};
        default: place = {base[MCH_BBUF_IDX_W-1:HalfW], low[HalfW-1:0]};
      endcase
    end
  endfunction

  // correction delay D by FFT size
  function [MCH_FB_DELAY_W-1:0] fb_delay;
    input [MCH_NLOG2_W-1:0] nlog2;
    begin
      case (nlog2)
        4'd8: fb_delay = MCH_FB_DELAY_256[MCH_FB_DELAY_W-1:0];
        4'd9: fb_delay = MCH_FB_DELAY_512[MCH_FB_DELAY_W-1:0];
        4'd10: fb_delay = MCH_FB_DELAY_1024[MCH_FB_DELAY_W-1:0];
        4'd11: fb_delay = MCH_FB_DELAY_2048[MCH_FB_DELAY_W-1:0];
        default: fb_delay = MCH_FB_DELAY_4096[MCH_FB_DELAY_W-1:0];
      endcase
    end
  endfunction

  // next nominal window, computed while the current one is read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_nom_q   <= {MCH_BBUF_IDX_W{1'b0}};
      next_rel_q   <= {MCH_BBUF_IDX_W{1'b0}};
      lost_diff_q  <= {MCH_BBUF_IDX_W{1'b0}};
      backlog_q    <= {(MCH_BUF_AW + 1) {1'b0}};
      avail_diff_q <= {MCH_BBUF_IDX_W{1'b0}};
      win_last_q   <= {MCH_BBUF_IDX_W{1'b0}};
      full_diff_q  <= {MCH_BBUF_IDX_W{1'b0}};
    end else begin
      next_nom_q  <= win_start_q + {{(MCH_BBUF_IDX_W - NW) {1'b0}}, npcp_q};
      next_rel_q  <= win_rel_q + {{(MCH_BBUF_IDX_W - NW) {1'b0}}, npcp_q};
      lost_diff_q <= seq_wr_index - pos_q;
      // The read position belongs to this burst only once its first window is placed, and it
      // lags a placement by two cycles, as for the overflow check.
      if (!backlog_live || !setup_age_q[1] || lost_diff_q[MCH_BBUF_IDX_W-1]) begin
        backlog_q <= {(MCH_BUF_AW + 1) {1'b0}};
      end else if (|lost_diff_q[MCH_BBUF_IDX_W-2:MCH_BUF_AW+1]) begin
        backlog_q <= {(MCH_BUF_AW + 1) {1'b1}};
      end else begin
        backlog_q <= lost_diff_q[MCH_BUF_AW:0];
      end
      avail_diff_q <= seq_ram_index - {pos_q[MCH_BBUF_IDX_W-1:1], 1'b1};
      win_last_q   <= (win_start_q + {{(MCH_BBUF_IDX_W - NW) {1'b0}}, n_q} - 1'b1) | {{(MCH_BBUF_IDX_W - 1) {1'b0}}, 1'b1};
      full_diff_q <= seq_ram_index - win_last_q;
    end
  end

  // issue fields
  wire [MCH_TAG_W-1:0] tag;
  assign tag[MCH_TAG_CTX_LSB+:MCH_CTX_W] = ctx_q;
  assign tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] = kind_q;
  assign tag[MCH_TAG_SYM_LSB+:MCH_SYM_W] = (kind_q == MCH_KIND_DATA) ? sym_q : {MCH_SYM_W{1'b0}};
  assign tag[MCH_TAG_LAST_BIT] = final_q | bad_now;
  assign tag[MCH_TAG_BAD_BIT] = bad_now;
  assign tag[MCH_TAG_AGC_BIT] = agc_final;
  assign tag[MCH_TAG_SHIFT_LSB+:MCH_SHIFT_W] = shift_sum_q;
  assign tag[MCH_TAG_EPOCH_LSB+:MCH_EPOCH_W] = {MCH_EPOCH_W{1'b0}};
  assign tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W] = nlog2_q;

  assign seq_job_ready = (state_q == MCH_BBUF_ST_IDLE);
  assign seq_issue = issue;
  assign seq_issue_addr = pos_q[MCH_BUF_AW-1:1];
  assign seq_issue_two = two;
  assign seq_issue_hi = pos_q[0];
  assign seq_issue_rel = rel_pos_q;
  assign seq_issue_first = (remain_q == n_q);
  assign seq_issue_last_a = (remain_q == 1);
  assign seq_issue_last_b = (remain_q == 2);
  assign seq_issue_tag = tag;
  assign seq_issue_freq = win_freq_q;
  assign seq_win_start = win_start_q;
  assign seq_win_id = win_id_q;
  assign seq_win_mask = win_mask_q;
  assign seq_chain_mask = mask_q;
  assign seq_done_valid = done_valid_q;
  assign seq_done_ctx = ctx_q;
  assign seq_done_nsym = nsym_q;
  assign seq_done_status = status_q;
  assign seq_done_flags = flags_q;
  assign seq_backlog = backlog_q;

endmodule
