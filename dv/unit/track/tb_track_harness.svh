// Clock, stimulus signals, table models, the reorder buffer and the tracking unit shared by both
// tracking benches. The FFT-order beats go to the reorder buffer and to tracking's FFT port, and
// tracking walks the pilots out of the reorder buffer as in the core.
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  logic in_valid;
  logic in_ready;
  logic in_take;
  logic [DATA_W-1:0] in_data;
  logic [MCH_BIN_W-1:0] in_bin;
  logic in_first;
  logic in_last;
  logic [MCH_TAG_W-1:0] in_tag;
  logic nat_valid;
  logic nat_ready;
  logic [DATA_W-1:0] nat_data;
  logic [MCH_BIN_W-1:0] nat_bin;
  logic nat_first;
  logic nat_last;
  logic [MCH_TAG_W-1:0] nat_tag;
  logic g_valid;
  logic [MCH_CTX_W-1:0] g_ctx;
  logic [MCH_G_W-1:0] g_value;
  logic go_valid;
  logic [MCH_CTX_W-1:0] go_ctx;
  logic pn_set;
  logic pat_set;
  logic [MCH_TBL_PN_AW-1:0] pn_addr;
  logic [MCH_TBL_PN_DW-1:0] pn_q1;
  logic [MCH_TBL_PN_DW-1:0] pn_data;
  logic [MCH_TBL_PAT_AW-1:0] pat_addr;
  logic [MCH_PAT_W-1:0] pat_q1;
  logic [MCH_PAT_W-1:0] pat_data;
  logic snap_valid;
  logic snap_bank;
  logic snap_odd;
  logic [MCH_LATTICE_W-1:0] snap_idx;
  logic [DATA_W-1:0] snap_data;
  logic rec_req;
  logic [MCH_CTX_W-1:0] rec_ctx;
  logic rec_grant;
  logic rec_valid;
  logic [MCH_CTX_REC_W-1:0] rec_data;
  logic cy_valid;
  logic cy_ready;
  logic cy_first;
  logic cy_last;
  logic [DATA_W-1:0] cy_data;
  logic [MCH_BIN_W-1:0] cy_bin;
  logic [MCH_CLASS_W-1:0] cy_class;
  logic [MCH_TAG_W-1:0] cy_tag;
  logic freq_valid;
  logic slip_valid;
  logic res_valid;
  logic [MCH_CTX_W-1:0] freq_ctx;
  logic [MCH_CTX_W-1:0] slip_ctx;
  logic [MCH_CTX_W-1:0] res_ctx;
  logic [MCH_PHASE_W-1:0] freq_delta;
  logic [MCH_DELTA_W-1:0] slip_delta;
  logic [MCH_RPT_COUNT_W-1:0] res_slips;
  logic [MCH_RPT_COUNT_W-1:0] res_stuffs;
  logic cor_valid;
  logic [MCH_CTX_W-1:0] cor_ctx;
  logic [MCH_SYM_W-1:0] cor_sym;
  logic [MCH_PHASE_W-1:0] cor_freq;
  logic [MCH_DELTA_W-1:0] cor_slip;

  // one correction record per good symbol; the benches count the steps and slips in it
  assign freq_valid = cor_valid && (cor_freq != '0);
  assign freq_ctx = cor_ctx;
  assign freq_delta = cor_freq;
  assign slip_valid = cor_valid && (cor_slip != 2'b00);
  assign slip_ctx = cor_ctx;
  assign slip_delta = cor_slip;

  // reorder buffer between the FFT-order stimulus and tracking
  logic reo_ready;
  logic trk_ready;
  logic head_valid;
  logic [MCH_TAG_W-1:0] head_tag;
  logic walk_valid;
  logic [MCH_BIN_W-1:0] walk_bin;
  logic walk_pop;
  logic [DATA_W-1:0] walk_data;
  logic credit;

  assign in_ready = reo_ready & trk_ready;

  mch_reorder u_reorder (
      .clk(clk),
      .rst_n(rst_n),
      .reo_in_take(in_take),
      .reo_in_ready(reo_ready),
      .reo_in_data(in_data),
      .reo_in_bin(in_bin),
      .reo_in_first(in_first),
      .reo_in_last(in_last),
      .reo_in_tag(in_tag),
      .reo_g_valid(g_valid),
      .reo_g_ctx(g_ctx),
      .reo_g(g_value),
      .reo_head_valid(head_valid),
      .reo_head_tag(head_tag),
      .reo_walk_valid(walk_valid),
      .reo_walk_bin(walk_bin),
      .reo_walk_pop(walk_pop),
      .reo_walk_data(walk_data),
      .reo_credit(credit),
      .reo_out_valid(nat_valid),
      .reo_out_ready(nat_ready),
      .reo_out_data(nat_data),
      .reo_out_bin(nat_bin),
      .reo_out_first(nat_first),
      .reo_out_last(nat_last),
      .reo_out_tag(nat_tag)
  );

  // Snapshot-done pulses as the core forms them: one at go for symbols 0 and 1, and one for
  // symbol j + 2 MCH_TRK_SNAP_LAG cycles after the channel estimator took symbol j's last bin.
  logic sdone_valid;
  logic [MCH_CTX_W-1:0] sdone_ctx;
  logic [MCH_SYM_W-1:0] sdone_sym;
  logic [MCH_TRK_BASE_W-1:0] sdone_base;

  // The benches write a burst's snapshots into the bank of its parity over SHORT windows, so
  // the burst's first channel-store block is 16 times that parity, as the core forms it.
  logic burst_parity;
  logic [MCH_CTX_NUM-1:0] ctx_parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_parity <= 1'b0;
      ctx_parity <= '0;
    end else if (in_take && in_first && in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_SHORT) begin
      burst_parity <= ~burst_parity;
      ctx_parity[in_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W]] <= burst_parity;
    end
  end

  assign sdone_base = {1'b0, ctx_parity[sdone_ctx], 4'd0};
  logic [MCH_TRK_SNAP_LAG-1:0] done_line;
  logic [MCH_CTX_W-1:0] done_ctx[MCH_TRK_SNAP_LAG];
  logic [MCH_SYM_W-1:0] done_sym[MCH_TRK_SNAP_LAG];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_line <= '0;
      sdone_valid <= 1'b0;
    end else begin
      done_line <= {done_line[MCH_TRK_SNAP_LAG-2:0],
                    cy_valid & cy_ready & cy_last & ~cy_tag[MCH_TAG_BAD_BIT] &
                    (cy_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA)};
      sdone_valid <= done_line[MCH_TRK_SNAP_LAG-1] | go_valid;
      sdone_ctx <= done_line[MCH_TRK_SNAP_LAG-1] ? done_ctx[MCH_TRK_SNAP_LAG-1] : go_ctx;
      sdone_sym <= done_line[MCH_TRK_SNAP_LAG-1] ? done_sym[MCH_TRK_SNAP_LAG-1] : MCH_SYM_W'(1);
      if (done_line[MCH_TRK_SNAP_LAG-1] && go_valid) begin
        $display("TEST FAILED: go met a snapshot-done pulse; the bench does not merge them");
      end
    end
  end

  always_ff @(posedge clk) begin
    done_ctx[0] <= cy_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W];
    done_sym[0] <= cy_tag[MCH_TAG_SYM_LSB+:MCH_SYM_W] + MCH_SYM_W'(2);
    for (int i = 1; i < MCH_TRK_SNAP_LAG; i++) begin
      done_ctx[i] <= done_ctx[i-1];
      done_sym[i] <= done_sym[i-1];
    end
  end

  // Foreign snapshot writes, as another burst's channel pass would make them, into the upper
  // third of the store, which the benches' bursts (bases 0 and 16) never use. They make the walk
  // give way to arriving writes.
  int snap_noise = 0;
  logic noise_valid;
  logic [MCH_TRK_BASE_W-1:0] noise_base;
  logic noise_odd;
  logic [MCH_LATTICE_W-1:0] noise_idx;
  logic [DATA_W-1:0] noise_data;

  initial void'($value$plusargs("snap_noise=%d", snap_noise));

  always @(posedge clk) begin
    noise_valid <= rst_n && (snap_noise > 0) && (($urandom % 100) < snap_noise);
    noise_base <= MCH_TRK_BASE_W'(32 + ($urandom % 16));
    noise_odd <= $urandom;
    noise_idx <= MCH_LATTICE_W'($urandom % 32);
    noise_data <= {$urandom, $urandom, $urandom, $urandom};
  end

  // the controller's record store; the benches write a burst's record before its windows
  mch_tb_rec_store #(
      .READERS(1),
      .CTX_W  (MCH_CTX_W),
      .REC_W  (MCH_CTX_REC_W)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .rec_req(rec_req),
      .rec_ctx(rec_ctx),
      .rec_grant(rec_grant),
      .rec_valid(rec_valid),
      .rec_data(rec_data)
  );

  mch_track dut (
      .clk(clk),
      .rst_n(rst_n),
      .track_in_take(in_take),
      .track_in_ready(trk_ready),
      .track_in_first(in_first),
      .track_in_last(in_last),
      .track_in_tag(in_tag),
      .track_nat_valid(nat_valid),
      .track_nat_ready(nat_ready),
      .track_nat_data(nat_data),
      .track_nat_bin(nat_bin),
      .track_nat_first(nat_first),
      .track_nat_last(nat_last),
      .track_nat_tag(nat_tag),
      .track_head_valid(head_valid),
      .track_head_tag(head_tag),
      .track_walk_valid(walk_valid),
      .track_walk_bin(walk_bin),
      .track_walk_pop(walk_pop),
      .track_walk_data(walk_data),
      .track_credit(credit),
      .track_sdone_valid(sdone_valid),
      .track_sdone_ctx(sdone_ctx),
      .track_sdone_sym(sdone_sym),
      .track_sdone_base(sdone_base),
      .track_g_valid(g_valid),
      .track_g_ctx(g_ctx),
      .track_g(g_value),
      .track_pn_set(pn_set),
      .track_pn_addr(pn_addr),
      .track_pn_data(pn_data),
      .track_pat_set(pat_set),
      .track_pat_addr(pat_addr),
      .track_pat_data(pat_data),
      .track_snap_valid(snap_valid | noise_valid),
      .track_snap_base(snap_valid ? {1'b0, snap_bank, 4'd0} : noise_base),
      .track_snap_odd(snap_valid ? snap_odd : noise_odd),
      .track_snap_idx(snap_valid ? snap_idx : noise_idx),
      .track_snap_data(snap_valid ? snap_data : noise_data),
      .track_rec_req(rec_req),
      .track_rec_ctx(rec_ctx),
      .track_rec_grant(rec_grant),
      .track_rec_valid(rec_valid),
      .track_rec_data(rec_data),
      .track_cy_valid(cy_valid),
      .track_cy_ready(cy_ready),
      .track_cy_data(cy_data),
      .track_cy_bin(cy_bin),
      .track_cy_class(cy_class),
      .track_cy_first(cy_first),
      .track_cy_last(cy_last),
      .track_cy_tag(cy_tag),
      .track_cor_valid(cor_valid),
      .track_cor_ctx(cor_ctx),
      .track_cor_sym(cor_sym),
      .track_cor_freq(cor_freq),
      .track_cor_slip(cor_slip),
      .track_res_valid(res_valid),
      .track_res_ctx(res_ctx),
      .track_res_slips(res_slips),
      .track_res_stuffs(res_stuffs)
  );
