// Clock, stimulus signals, table models and the tracking unit shared by both tracking benches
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
  logic [MCH_CTX_W-1:0] ctx_id;
  logic [MCH_CTX_REC_W-1:0] ctx_rec;
  logic [MCH_CTX_REC_W-1:0] ctx_table[MCH_CTX_NUM];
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

  mch_track dut (
      .clk(clk),
      .rst_n(rst_n),
      .track_in_take(in_take),
      .track_in_ready(in_ready),
      .track_in_data(in_data),
      .track_in_bin(in_bin),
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
      .track_g_valid(g_valid),
      .track_g_ctx(g_ctx),
      .track_g(g_value),
      .track_go_valid(go_valid),
      .track_go_ctx(go_ctx),
      .track_pn_set(pn_set),
      .track_pn_addr(pn_addr),
      .track_pn_data(pn_data),
      .track_pat_set(pat_set),
      .track_pat_addr(pat_addr),
      .track_pat_data(pat_data),
      .track_snap_valid(snap_valid),
      .track_snap_bank(snap_bank),
      .track_snap_odd(snap_odd),
      .track_snap_idx(snap_idx),
      .track_snap_data(snap_data),
      .track_ctx_id(ctx_id),
      .track_ctx_rec(ctx_rec),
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
