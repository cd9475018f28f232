// Pilot phase estimate of each data symbol as it leaves the FFT. Every beat is classified
// against the pilot lattice, and pilot bins are pre-rotated by the predicted ramp, multiplied
// by the conjugate snapshot of H and summed per half band. The symbol's parameters are kept
// in two banks, so that one symbol's tail and the next one's head share the pipeline, and the
// sums go to the loop half at the symbol's last beat.
module mch_track_est (
    clk,
    rst_n,
    est_in_take,
    est_in_ready,
    est_in_data,
    est_in_bin,
    est_in_first,
    est_in_last,
    est_in_tag,
    est_ctx_rec,
    est_g_valid,
    est_g_ctx,
    est_g,
    est_go_valid,
    est_go_ctx,
    est_pn_addr,
    est_pn_data,
    est_pat_addr,
    est_pat_data,
    est_pn_set,
    est_pat_set,
    est_snap_rd_en,
    est_snap_rd_bank,
    est_snap_rd_addr,
    est_snap_rd_data,
    est_cy_done,
    est_rec_valid,
    est_rec_data,
    est_rec_pop,
    est_cor_valid,
    est_cor_ctx,
    est_cor_sym,
    est_cor_freq,
    est_cor_slip,
    est_res_valid,
    est_res_ctx,
    est_res_slips,
    est_res_stuffs
);

  `include "mch_all.vh"
  `include "mch_track.vh"

  localparam integer REC_W = MCH_TRK_ANG_W + MCH_TRK_RAMP_W + MCH_USED_W + MCH_DESC_PSPACE_W + MCH_PAT_W;

  input wire clk;
  input wire rst_n;
  input wire est_in_take;
  output wire est_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] est_in_data;
  input wire [MCH_BIN_W-1:0] est_in_bin;
  input wire est_in_first;
  input wire est_in_last;
  input wire [MCH_TAG_W-1:0] est_in_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the numerology, chain mask, table set and loop registers are used
  input wire [MCH_CTX_REC_W-1:0] est_ctx_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire est_g_valid;
  input wire [MCH_CTX_W-1:0] est_g_ctx;
  input wire [MCH_G_W-1:0] est_g;
  input wire est_go_valid;
  input wire [MCH_CTX_W-1:0] est_go_ctx;
  output wire [MCH_TBL_PN_AW-1:0] est_pn_addr;
  input wire [MCH_TBL_PN_DW-1:0] est_pn_data;
  output wire [MCH_TBL_PAT_AW-1:0] est_pat_addr;
  input wire [MCH_PAT_W-1:0] est_pat_data;
  output wire est_pn_set;
  output wire est_pat_set;
  output wire est_snap_rd_en;
  output wire [1:0] est_snap_rd_bank;
  output wire [MCH_LATTICE_W-1:0] est_snap_rd_addr;
  input wire [MCH_TRK_SNAP_W-1:0] est_snap_rd_data;
  input wire est_cy_done;
  output wire est_rec_valid;
  output wire [REC_W-1:0] est_rec_data;
  input wire est_rec_pop;
  output wire est_cor_valid;
  output wire [MCH_CTX_W-1:0] est_cor_ctx;
  output wire [MCH_SYM_W-1:0] est_cor_sym;
  output wire [MCH_PHASE_W-1:0] est_cor_freq;
  output wire [MCH_DELTA_W-1:0] est_cor_slip;
  output wire est_res_valid;
  output wire [MCH_CTX_W-1:0] est_res_ctx;
  output wire [MCH_RPT_COUNT_W-1:0] est_res_slips;
  output wire [MCH_RPT_COUNT_W-1:0] est_res_stuffs;

  localparam integer CTXN = MCH_CTX_NUM;
  localparam integer DATA_W = MCH_CHAINS * MCH_CPLX_W;
  localparam integer CHAIN_TERM_W = MCH_TRK_PROD_W - 4;
  localparam integer ZSUM_W = CHAIN_TERM_W + 2;
  localparam integer PIPE = 14;
  localparam [MCH_TRK_EST_AW+1:0] EST_LIMIT = MCH_TRK_EST_LIMIT[MCH_TRK_EST_AW+1:0];

  // ---------------------------------------------------------------------------------------
  // per-context state
  reg [MCH_G_W-1:0] ctx_g[0:CTXN-1];
  reg ctx_go[0:CTXN-1];
  reg ctx_parity[0:CTXN-1];
  reg [MCH_SHIFT_W-1:0] ctx_full_shift[0:CTXN-1];

  // ---------------------------------------------------------------------------------------
  // input register
  reg r1_valid;
  reg [DATA_W-1:0] r1_data;
  reg [MCH_BIN_W-1:0] r1_bin;
  reg r1_first;
  reg r1_last;
  reg [MCH_TAG_W-1:0] r1_tag;

  wire [MCH_CTX_W-1:0] in_ctx;
  wire [MCH_KIND_W-1:0] in_kind;
  wire [MCH_SYM_W-1:0] in_sym;
  wire in_data_start;
  wire [MCH_CTX_W-1:0] r1_ctx;
  wire [MCH_KIND_W-1:0] r1_kind;
  wire [MCH_SYM_W-1:0] r1_sym;
  wire r1_is_data;
  wire r1_start;
  wire r1_bad;

  reg [MCH_TRK_COUNT_W-1:0] in_seq;
  reg [MCH_TRK_COUNT_W-1:0] out_seq;
  reg [MCH_TRK_SNAP_LAG-1:0] done_pipe;
  reg [MCH_TRK_EST_AW+1:0] outstanding;
  wire snapshot_ready;
  wire divider_busy;
  wire [MCH_TRK_COUNT_W-1:0] seq_gap;
  wire est_drop;

  assign in_ctx = est_in_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W];
  assign in_kind = est_in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W];
  assign in_sym = est_in_tag[MCH_TAG_SYM_LSB+:MCH_SYM_W];
  assign in_data_start = est_in_first & (in_kind == MCH_KIND_DATA);

  // a data symbol waits for its snapshot bank and for room in the estimate queue
  assign seq_gap = in_seq - out_seq;
  assign snapshot_ready = (in_sym < 2) ? ctx_go[in_ctx] : (seq_gap <= 1);
  assign est_in_ready = ~(in_data_start & (~snapshot_ready | divider_busy |
      (outstanding >= EST_LIMIT)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= est_in_take;
    end
  end

  always @(posedge clk) begin
    r1_data  <= est_in_data;
    r1_bin   <= est_in_bin;
    r1_first <= est_in_first;
    r1_last  <= est_in_last;
    r1_tag   <= est_in_tag;
  end

  assign r1_ctx = r1_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W];
  assign r1_kind = r1_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W];
  assign r1_sym = r1_tag[MCH_TAG_SYM_LSB+:MCH_SYM_W];
  assign r1_is_data = r1_valid & (r1_kind == MCH_KIND_DATA);
  assign r1_start = r1_is_data & r1_first;
  assign r1_bad = r1_tag[MCH_TAG_BAD_BIT];

  // snapshot release: the channel estimator has taken symbol j-2 and had its lag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_seq <= {MCH_TRK_COUNT_W{1'b0}};
      out_seq <= {MCH_TRK_COUNT_W{1'b0}};
      done_pipe <= {MCH_TRK_SNAP_LAG{1'b0}};
      outstanding <= {(MCH_TRK_EST_AW + 2) {1'b0}};
    end else begin
      if (est_in_take && in_data_start) begin
        in_seq <= in_seq + 1'b1;
      end
      done_pipe <= {done_pipe[MCH_TRK_SNAP_LAG-2:0], est_cy_done};
      if (done_pipe[MCH_TRK_SNAP_LAG-1]) begin
        out_seq <= out_seq + 1'b1;
      end
      outstanding <= outstanding + {{(MCH_TRK_EST_AW + 1) {1'b0}}, est_in_take & in_data_start} -
          {{(MCH_TRK_EST_AW + 1) {1'b0}}, est_rec_pop} - {{(MCH_TRK_EST_AW + 1) {1'b0}}, est_drop};
    end
  end

  // ---------------------------------------------------------------------------------------
  // symbol parameters, double-banked so that the tail of one symbol and the head of the next
  // can share the pipeline
  reg sym_bank;
  reg [MCH_NLOG2_W-1:0] bank_nlog2[0:1];
  reg [MCH_USED_W-1:0] bank_used[0:1];
  reg [MCH_DESC_PSPACE_W-1:0] bank_spacing[0:1];
  reg [MCH_PAT_W-1:0] bank_offset[0:1];
  reg [MCH_CHAINS-1:0] bank_mask[0:1];
  reg [MCH_G_W-1:0] bank_g[0:1];
  reg [MCH_SHIFT_W-1:0] bank_shift[0:1];
  reg [MCH_TRK_DRIFT_W-1:0] bank_drift[0:1];
  reg [MCH_TRK_RAMP_W-1:0] bank_ramp[0:1];
  reg [1:0] bank_snap[0:1];
  reg [MCH_CP_W-1:0] bank_cp[0:1];
  reg [3:0] bank_kf[0:1];
  reg [3:0] bank_kt[0:1];
  reg [7:0] bank_hyst[0:1];
  reg [MCH_TRK_RU_W-1:0] bank_ru[0:1];
  reg [MCH_TRK_RS_W-1:0] bank_rs[0:1];
  reg [MCH_TAG_W-1:0] bank_tag[0:1];
  reg [MCH_TRK_K_W+1:0] bank_clo[0:1];
  wire [MCH_TRK_K_W+1:0] geo_clo;
  wire geo_done;
  wire [MCH_TRK_K_W-1:0] span_floor;
  reg [PIPE:2] p_valid;
  reg [PIPE:2] p_bank;
  reg [PIPE:2] p_last;
  wire [MCH_PAT_W-1:0] offset_now;
  reg ru_busy_q;
  wire ru_done;
  reg bank_tset[0:1];
  reg [MCH_PAT_W-1:0] pattern_step;
  reg pattern_fresh_s2;
  reg pattern_fresh_s3;

  wire [MCH_USED_W-1:0] rec_used;
  wire [MCH_DESC_PSPACE_W-1:0] rec_spacing;
  wire [MCH_DESC_PPERIOD_W-1:0] rec_period;
  wire [MCH_CP_W-1:0] rec_cp;
  wire [MCH_NLOG2_W-1:0] r1_nlog2;
  wire [MCH_SHIFT_W-1:0] rel_shift;
  wire [MCH_TRK_DRIFT_W-1:0] drift_used;
  wire signed [MCH_TRK_RAMP_W+4:0] ramp_base;
  // the ramp is kept modulo 2^24
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_TRK_RAMP_W+12:0] ramp_scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MCH_PAT_W-1:0] pattern_next;
  wire [MCH_CP_W+1:0] symbol_len;
  wire [MCH_TRK_RU_W-1:0] ru_value;
  wire [MCH_TRK_RS_W-1:0] rs_value;
  wire ru_busy;
  wire rs_busy;

  assign rec_used = est_ctx_rec[MCH_TRK_USED_LSB+:MCH_USED_W];
  assign rec_spacing = est_ctx_rec[MCH_TRK_PSPACE_LSB+:MCH_DESC_PSPACE_W];
  assign rec_period = est_ctx_rec[MCH_TRK_PPER_LSB+:MCH_DESC_PPERIOD_W];
  assign rec_cp = est_ctx_rec[MCH_TRK_CP_LSB+:MCH_CP_W];
  assign r1_nlog2 = r1_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W];
  assign rel_shift = r1_tag[MCH_TAG_SHIFT_LSB+:MCH_SHIFT_W] - ctx_full_shift[r1_ctx];

  assign ramp_base = $signed(
      {{9{rel_shift[MCH_SHIFT_W-1]}}, rel_shift, 8'd0}
  ) - $signed(
      {{(MCH_TRK_RAMP_W + 5 - MCH_TRK_DRIFT_W) {drift_used[MCH_TRK_DRIFT_W-1]}}, drift_used}
  );
  assign ramp_scaled = {{8{ramp_base[MCH_TRK_RAMP_W+4]}}, ramp_base} << (5'd16 - {1'b0, r1_nlog2});
  assign pattern_next = (r1_sym == {MCH_SYM_W{1'b0}}) ? {MCH_PAT_W{1'b0}} :
      ((pattern_step + 1'b1 == rec_period) ? {MCH_PAT_W{1'b0}} : pattern_step + 1'b1);
  assign symbol_len = ({{(MCH_CP_W + 1) {1'b0}}, 1'b1} << r1_nlog2) + {2'b00, rec_cp};
  assign divider_busy = ru_busy | rs_busy;

  mch_track_div #(
      .DIVIDEND_LOG2(21),
      .DIVISOR_W(MCH_TRK_K_W),
      .QUOTIENT_W(MCH_TRK_RU_W)
  ) u_div_span (
      .clk(clk),
      .rst_n(rst_n),
      .div_start(geo_done),
      .div_divisor(span_floor),
      .div_busy(ru_busy),
      .div_quotient(ru_value)
  );

  mch_track_div #(
      .DIVIDEND_LOG2(25),
      .DIVISOR_W(MCH_CP_W + 2),
      .QUOTIENT_W(MCH_TRK_RS_W)
  ) u_div_symbol (
      .clk(clk),
      .rst_n(rst_n),
      .div_start(r1_start),
      .div_divisor(symbol_len),
      .div_busy(rs_busy),
      .div_quotient(rs_value)
  );

  assign est_pat_addr = pattern_next[MCH_TBL_PAT_AW-1:0];
  assign est_pat_set  = est_ctx_rec[MCH_TRK_TSET_BIT];
  assign est_pn_set   = bank_tset[p_bank[3]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_bank <= 1'b0;
      pattern_step <= {MCH_PAT_W{1'b0}};
      pattern_fresh_s2 <= 1'b0;
      pattern_fresh_s3 <= 1'b0;
    end else begin
      pattern_fresh_s2 <= r1_start;
      pattern_fresh_s3 <= pattern_fresh_s2;
      if (r1_start) begin
        sym_bank <= ~sym_bank;
        pattern_step <= pattern_next;
      end
    end
  end

  // the bank of the new symbol is the one the previous symbol did not use
  always @(posedge clk) begin
    if (r1_start) begin
      bank_nlog2[~sym_bank] <= r1_nlog2;
      bank_tset[~sym_bank] <= est_ctx_rec[MCH_TRK_TSET_BIT];
      bank_used[~sym_bank] <= rec_used;
      bank_spacing[~sym_bank] <= rec_spacing;
      bank_mask[~sym_bank] <= est_ctx_rec[MCH_TRK_MASK_LSB+:MCH_CHAINS];
      bank_g[~sym_bank] <= ctx_g[r1_ctx];
      bank_shift[~sym_bank] <= rel_shift;
      bank_drift[~sym_bank] <= drift_used;
      bank_ramp[~sym_bank] <= ramp_scaled[MCH_TRK_RAMP_W-1:0];
      bank_snap[~sym_bank] <= {ctx_parity[r1_ctx], r1_sym[0]};
      bank_cp[~sym_bank] <= rec_cp;
      bank_kf[~sym_bank] <= est_ctx_rec[MCH_TRK_LOOP_LSB+:4];
      bank_kt[~sym_bank] <= est_ctx_rec[MCH_TRK_LOOP_LSB+8+:4];
      bank_hyst[~sym_bank] <= est_ctx_rec[MCH_TRK_HYST_LSB+:8];
    end
    if (pattern_fresh_s3) begin
      bank_offset[sym_bank] <= offset_now;
    end
    if (r1_is_data && r1_last) begin
      bank_tag[r1_start?~sym_bank : sym_bank] <= r1_tag;
    end
    if (geo_done) begin
      bank_clo[sym_bank] <= geo_clo;
    end
    if (ru_done) begin
      bank_ru[sym_bank] <= ru_value;
      bank_rs[sym_bank] <= rs_value;
    end
  end

  // the dividers finish together, long before the symbol's last beat

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ru_busy_q <= 1'b0;
    end else begin
      ru_busy_q <= ru_busy | rs_busy;
    end
  end

  assign ru_done = ru_busy_q & ~(ru_busy | rs_busy);

  // lattice offset: pattern entry mod Df, read two cycles after the symbol start
  wire [MCH_PAT_W:0] offset_1;
  wire [MCH_PAT_W:0] offset_2;
  // three subtractions leave the entry below 32
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_PAT_W:0] offset_3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MCH_DESC_PSPACE_W-1:0] spacing_now;

  assign spacing_now = bank_spacing[sym_bank];
  assign offset_1 = ({1'b0, est_pat_data} >= {1'b0, spacing_now[MCH_PAT_W-1:0]} && spacing_now <= 6'd31) ?
      ({1'b0, est_pat_data} - {1'b0, spacing_now[MCH_PAT_W-1:0]}) : {1'b0, est_pat_data};
  assign offset_2 = (offset_1 >= {1'b0, spacing_now[MCH_PAT_W-1:0]} && spacing_now <= 6'd31) ?
      (offset_1 - {1'b0, spacing_now[MCH_PAT_W-1:0]}) : offset_1;
  assign offset_3 = (offset_2 >= {1'b0, spacing_now[MCH_PAT_W-1:0]} && spacing_now <= 6'd31) ?
      (offset_2 - {1'b0, spacing_now[MCH_PAT_W-1:0]}) : offset_2;
  assign offset_now = offset_3[MCH_PAT_W-1:0];

  // ---------------------------------------------------------------------------------------
  // pilot geometry of the symbol
  wire [MCH_TRK_K_W+1:0] geo_span;

  mch_track_geom u_geom (
      .clk(clk),
      .rst_n(rst_n),
      .geo_start(pattern_fresh_s3),
      .geo_nlog2(bank_nlog2[sym_bank]),
      .geo_used(bank_used[sym_bank]),
      .geo_spacing(spacing_now),
      .geo_offset(offset_now),
      .geo_done(geo_done),
      .geo_span(geo_span),
      .geo_center(geo_clo)
  );

  assign span_floor = ($signed(geo_span) < 17) ? 13'd17 : geo_span[MCH_TRK_K_W-1:0];

  // ---------------------------------------------------------------------------------------
  // beat pipeline: r2 (bank ready), r3 (subcarrier), r4..r6 (lattice), r11 (pre-rotated)
  reg [DATA_W-1:0] r2_data;
  reg [MCH_BIN_W-1:0] r2_bin;
  reg [MCH_BIN_W-1:0] r3_n;
  reg r3_first;
  wire [MCH_BIN_W-1:0] r2_n;
  wire [MCH_NLOG2_W-1:0] r2_nlog2;
  // only the mask below N is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_BIN_W:0] r2_size;
  /* verilator lint_on UNUSEDSIGNAL */
  reg r2_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid <= {(PIPE - 1) {1'b0}};
      p_bank  <= {(PIPE - 1) {1'b0}};
      p_last  <= {(PIPE - 1) {1'b0}};
    end else begin
      p_valid <= {p_valid[PIPE-1:2], r1_is_data};
      p_bank  <= {p_bank[PIPE-1:2], r1_start ? ~sym_bank : sym_bank};
      p_last  <= {p_last[PIPE-1:2], r1_last};
    end
  end

  always @(posedge clk) begin
    r2_data <= r1_data;
    r2_bin <= r1_bin;
    r2_first <= r1_first;
    r3_n <= r2_n;
    r3_first <= r2_first;
  end

  assign r2_nlog2 = bank_nlog2[p_bank[2]];
  assign r2_size = {{MCH_BIN_W{1'b0}}, 1'b1} << r2_nlog2;
  assign r2_n = (r2_bin - {{(MCH_BIN_W - MCH_G_W - 2) {bank_g[p_bank[2]][MCH_G_W-1]}}, bank_g[p_bank[2]], 2'b00}) &
      (r2_size[MCH_BIN_W-1:0] - 1'b1);

  // pilot PN bit, read with the subcarrier index
  assign est_pn_addr = r3_n[MCH_BIN_W-1:5];
  reg [4:0] pn_bit_r4;
  reg [4:0] pn_bit_r5;
  reg [PIPE:6] p_pn;

  always @(posedge clk) begin
    pn_bit_r4 <= r3_n[4:0];
    pn_bit_r5 <= pn_bit_r4;
    p_pn <= {p_pn[PIPE-1:6], est_pn_data[pn_bit_r5]};
  end

  // lattice
  wire [MCH_TRK_K_W-1:0] k_r4;
  wire [MCH_CLASS_W-1:0] class_r6;
  wire [MCH_LATTICE_W-1:0] index_r6;
  wire lower_r6;
  wire [MCH_PAT_W-1:0] offset_r3;

  assign offset_r3 = (r3_first && pattern_fresh_s3) ? offset_now : bank_offset[p_bank[3]];

  mch_track_lattice u_lattice (
      .clk(clk),
      .lat_advance(1'b1),
      .lat_bin(r3_n),
      .lat_nlog2(bank_nlog2[p_bank[3]]),
      .lat_used(bank_used[p_bank[3]]),
      .lat_spacing(bank_spacing[p_bank[3]]),
      .lat_offset(offset_r3),
      .lat_k_s1(k_r4),
      .lat_class(class_r6),
      .lat_index(index_r6),
      .lat_lower(lower_r6)
  );

  // snapshot read of the pilot's lattice index
  wire pilot_r6;

  assign pilot_r6 = p_valid[6] & (class_r6 == MCH_CLASS_PILOT);
  assign est_snap_rd_en = pilot_r6;
  assign est_snap_rd_bank = bank_snap[p_bank[6]];
  assign est_snap_rd_addr = index_r6;

  reg [PIPE:7] p_pilot;
  reg [PIPE:7] p_lower;
  reg [DATA_W-1:0] snap_r9;
  reg [DATA_W-1:0] snap_r10;
  reg [DATA_W-1:0] snap_r11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_pilot <= {(PIPE - 6) {1'b0}};
    end else begin
      p_pilot <= {p_pilot[PIPE-1:7], pilot_r6};
    end
  end

  always @(posedge clk) begin
    p_lower  <= {p_lower[PIPE-1:7], lower_r6};
    snap_r9  <= est_snap_rd_data;
    snap_r10 <= snap_r9;
    snap_r11 <= snap_r10;
  end

  // predicted ramp at the pilot: (k r_p) mod 2^24, rounded to the table index
  // the products are kept modulo 2^24
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [MCH_TRK_K_W+MCH_TRK_HALF_W:0] ramp_lo_r5;
  reg signed [MCH_TRK_K_W+MCH_TRK_HALF_W:0] ramp_hi_r5;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MCH_TRK_RAMP_W-1:0] ramp_r6;
  reg [MCH_TRK_IDX_W-1:0] index_r7;
  reg [MCH_TRK_RAMP_W-1:0] ramp_pred_r4;
  // the table index is the top ten bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_TRK_RAMP_W-1:0] ramp_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ramp_rounded = ramp_r6 + 24'd8192;

  always @(posedge clk) begin
    ramp_pred_r4 <= bank_ramp[p_bank[3]];
    ramp_lo_r5 <= $signed(k_r4) * $signed({1'b0, ramp_pred_r4[MCH_TRK_HALF_W-1:0]});
    ramp_hi_r5 <= $signed(k_r4) * $signed({1'b0, ramp_pred_r4[MCH_TRK_RAMP_W-1:MCH_TRK_HALF_W]});
    ramp_r6 <= ramp_lo_r5[MCH_TRK_RAMP_W-1:0] + {ramp_hi_r5[MCH_TRK_HALF_W-1:0], {MCH_TRK_HALF_W{1'b0}}};
    index_r7 <= ramp_rounded[MCH_TRK_RAMP_W-1-:MCH_TRK_IDX_W];
  end

  wire [MCH_TRK_TRIG_W-1:0] cos_r9;
  wire [MCH_TRK_TRIG_W-1:0] sin_r9;
  reg [DATA_W-1:0] data_pipe[3:9];
  wire [DATA_W-1:0] rotated_r11;

  mch_track_sincos u_sincos (
      .clk(clk),
      .sc_advance(1'b1),
      .sc_index(index_r7),
      .sc_cos(cos_r9),
      .sc_sin(sin_r9)
  );

  integer d;
  always @(posedge clk) begin
    data_pipe[3] <= r2_data;
    for (d = 4; d <= 9; d = d + 1) begin
      data_pipe[d] <= data_pipe[d-1];
    end
  end

  mch_track_rot u_rot (
      .clk(clk),
      .rot_advance(1'b1),
      .rot_in(data_pipe[9]),
      .rot_cos(cos_r9),
      .rot_sin(sin_r9),
      .rot_out(rotated_r11)
  );

  // pilot term: sign * sum over chains of floor(Z conj(H) / 16)
  reg signed [2*MCH_CHAINS*ZSUM_W-1:0] term_r13;
  reg signed [ZSUM_W-1:0] zr_r14;
  reg signed [ZSUM_W-1:0] zi_r14;
  wire signed [ZSUM_W-1:0] zr_sum;
  wire signed [ZSUM_W-1:0] zi_sum;

  genvar c;
  generate
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin : g_chain
      reg signed [2*MCH_FFT_W-1:0] zrhr;
      reg signed [2*MCH_FFT_W-1:0] zqhq;
      reg signed [2*MCH_FFT_W-1:0] zqhr;
      reg signed [2*MCH_FFT_W-1:0] zrhq;
      reg enable_r12;
      wire signed [MCH_FFT_W-1:0] zr;
      wire signed [MCH_FFT_W-1:0] zq;
      wire signed [MCH_FFT_W-1:0] hr;
      wire signed [MCH_FFT_W-1:0] hq;
      wire signed [MCH_TRK_PROD_W-1:0] re_full;
      wire signed [MCH_TRK_PROD_W-1:0] im_full;

      assign zr = rotated_r11[c*MCH_CPLX_W+:MCH_FFT_W];
      assign zq = rotated_r11[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W];
      assign hr = snap_r11[c*MCH_CPLX_W+:MCH_FFT_W];
      assign hq = snap_r11[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W];

      always @(posedge clk) begin
        zrhr <= zr * hr;
        zqhq <= zq * hq;
        zqhr <= zq * hr;
        zrhq <= zr * hq;
        enable_r12 <= bank_mask[p_bank[11]][c];
      end

      assign re_full = {zrhr[2*MCH_FFT_W-1], zrhr} + {zqhq[2*MCH_FFT_W-1], zqhq};
      assign im_full = {zqhr[2*MCH_FFT_W-1], zqhr} - {zrhq[2*MCH_FFT_W-1], zrhq};

      always @(posedge clk) begin
        term_r13[2*c*ZSUM_W+:ZSUM_W] <= chain_term(re_full, enable_r12);
        term_r13[(2*c+1)*ZSUM_W+:ZSUM_W] <= chain_term(im_full, enable_r12);
      end
    end
  endgenerate

  // chain term after the shift, masked
  function signed [ZSUM_W-1:0] chain_term;
    input signed [MCH_TRK_PROD_W-1:0] value;
    input enable;
    begin
      chain_term = enable ? {{2{value[MCH_TRK_PROD_W-1]}}, value[MCH_TRK_PROD_W-1:4]} :
          {ZSUM_W{1'b0}};
    end
  endfunction

  // Two carry-save layers reduce the four chain terms to two words, so the stage holds one
  // carry chain. The sum is exact modulo 2^ZSUM_W, which no pilot term reaches.
  function [ZSUM_W-1:0] sum4;
    input [ZSUM_W-1:0] a;
    input [ZSUM_W-1:0] b;
    input [ZSUM_W-1:0] e;
    input [ZSUM_W-1:0] f;
    reg [ZSUM_W-1:0] save1;
    reg [ZSUM_W-1:0] carry1;
    reg [ZSUM_W-1:0] save2;
    reg [ZSUM_W-1:0] carry2;
    begin
      save1 = a ^ b ^ e;
      carry1 = {
        (a[ZSUM_W-2:0] & b[ZSUM_W-2:0]) | (a[ZSUM_W-2:0] & e[ZSUM_W-2:0]) |
          (b[ZSUM_W-2:0] & e[ZSUM_W-2:0]),
        1'b0
      };
      save2 = save1 ^ carry1 ^ f;
      carry2 = {
        (save1[ZSUM_W-2:0] & carry1[ZSUM_W-2:0]) | (save1[ZSUM_W-2:0] & f[ZSUM_W-2:0]) |
          (carry1[ZSUM_W-2:0] & f[ZSUM_W-2:0]),
        1'b0
      };
      sum4 = save2 + carry2;
    end
  endfunction

  assign zr_sum = sum4(
      term_r13[0*ZSUM_W+:ZSUM_W],
      term_r13[2*ZSUM_W+:ZSUM_W],
      term_r13[4*ZSUM_W+:ZSUM_W],
      term_r13[6*ZSUM_W+:ZSUM_W]
  );
  assign zi_sum = sum4(
      term_r13[1*ZSUM_W+:ZSUM_W],
      term_r13[3*ZSUM_W+:ZSUM_W],
      term_r13[5*ZSUM_W+:ZSUM_W],
      term_r13[7*ZSUM_W+:ZSUM_W]
  );

  always @(posedge clk) begin
    zr_r14 <= zr_sum;
    zi_r14 <= zi_sum;
  end

  // half-band sums
  reg signed [MCH_TRK_ACC_W-1:0] acc_lo_r;
  reg signed [MCH_TRK_ACC_W-1:0] acc_lo_i;
  reg signed [MCH_TRK_ACC_W-1:0] acc_hi_r;
  reg signed [MCH_TRK_ACC_W-1:0] acc_hi_i;
  wire add_r14;
  wire start_r14;
  wire negate_r14;
  wire signed [MCH_TRK_ACC_W-1:0] zr_wide;
  wire signed [MCH_TRK_ACC_W-1:0] zi_wide;
  wire [MCH_TRK_ACC_W-1:0] negate_mask;
  wire [MCH_TRK_ACC_W-1:0] negate_carry;
  wire hit_lo_r14;
  wire hit_hi_r14;
  wire [MCH_TRK_ACC_W-1:0] addend_r;
  wire [MCH_TRK_ACC_W-1:0] addend_i;
  wire [MCH_TRK_ACC_W-1:0] base_lo_r;
  wire [MCH_TRK_ACC_W-1:0] base_lo_i;
  wire [MCH_TRK_ACC_W-1:0] base_hi_r;
  wire [MCH_TRK_ACC_W-1:0] base_hi_i;
  reg [PIPE:3] p_first;

  always @(posedge clk) begin
    p_first <= {p_first[PIPE-1:3], r2_first};
  end

  assign add_r14 = p_valid[14] & p_pilot[14];
  assign start_r14 = p_valid[14] & p_first[14];
  assign zr_wide = {{(MCH_TRK_ACC_W - ZSUM_W) {zr_r14[ZSUM_W-1]}}, zr_r14};
  assign zi_wide = {{(MCH_TRK_ACC_W - ZSUM_W) {zi_r14[ZSUM_W-1]}}, zi_r14};

  // The PN sign is applied as an inversion and a carry-in of the accumulating add, which keeps
  // the negation out of the chain sum's stage.
  assign negate_r14 = p_pn[14];
  assign negate_mask = {MCH_TRK_ACC_W{negate_r14}};
  assign negate_carry = {{(MCH_TRK_ACC_W - 1) {1'b0}}, negate_r14};
  assign addend_r = zr_wide ^ negate_mask;
  assign addend_i = zi_wide ^ negate_mask;
  assign hit_lo_r14 = add_r14 & p_lower[14];
  assign hit_hi_r14 = add_r14 & ~p_lower[14];
  assign base_lo_r = start_r14 ? {MCH_TRK_ACC_W{1'b0}} : acc_lo_r;
  assign base_lo_i = start_r14 ? {MCH_TRK_ACC_W{1'b0}} : acc_lo_i;
  assign base_hi_r = start_r14 ? {MCH_TRK_ACC_W{1'b0}} : acc_hi_r;
  assign base_hi_i = start_r14 ? {MCH_TRK_ACC_W{1'b0}} : acc_hi_i;

  always @(posedge clk) begin
    if (hit_lo_r14) begin
      acc_lo_r <= base_lo_r + addend_r + negate_carry;
      acc_lo_i <= base_lo_i + addend_i + negate_carry;
    end else if (start_r14) begin
      acc_lo_r <= {MCH_TRK_ACC_W{1'b0}};
      acc_lo_i <= {MCH_TRK_ACC_W{1'b0}};
    end
    if (hit_hi_r14) begin
      acc_hi_r <= base_hi_r + addend_r + negate_carry;
      acc_hi_i <= base_hi_i + addend_i + negate_carry;
    end else if (start_r14) begin
      acc_hi_r <= {MCH_TRK_ACC_W{1'b0}};
      acc_hi_i <= {MCH_TRK_ACC_W{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------------------
  // binding state: g, channel pass done, FULL window shift and burst parity
  wire short_start;
  wire full_end;
  wire bad_end;
  reg burst_count;
  integer x;

  assign short_start = r1_valid & r1_first & (r1_kind == MCH_KIND_SHORT);
  assign full_end = r1_valid & r1_last & (r1_kind == MCH_KIND_FULL);
  assign bad_end = r1_valid & r1_last & r1_bad & (r1_kind != MCH_KIND_DATA);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (x = 0; x < CTXN; x = x + 1) begin
        ctx_g[x] <= {MCH_G_W{1'b0}};
        ctx_go[x] <= 1'b0;
        ctx_parity[x] <= 1'b0;
        ctx_full_shift[x] <= {MCH_SHIFT_W{1'b0}};
      end
      burst_count <= 1'b0;
    end else begin
      if (est_g_valid) begin
        ctx_g[est_g_ctx]  <= est_g;
        ctx_go[est_g_ctx] <= 1'b0;
      end
      if (est_go_valid) begin
        ctx_go[est_go_ctx] <= 1'b1;
      end
      if (full_end) begin
        ctx_full_shift[r1_ctx] <= r1_tag[MCH_TAG_SHIFT_LSB+:MCH_SHIFT_W];
      end
      // a slot's release from its previous burst must not let this burst's first symbols
      // through before the new channel pass
      if (short_start) begin
        ctx_parity[r1_ctx] <= burst_count;
        burst_count <= ~burst_count;
        ctx_go[r1_ctx] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // angles and loops
  wire [MCH_TRK_SYM_W-1:0] bank_pack[0:1];

  genvar v;
  generate
    for (v = 0; v < 2; v = v + 1) begin : g_pack
      assign bank_pack[v] = {
        bank_tag[v],
        bank_shift[v],
        bank_ru[v],
        bank_rs[v],
        bank_ramp[v],
        bank_drift[v],
        bank_clo[v],
        bank_g[v],
        bank_cp[v],
        bank_nlog2[v],
        bank_kf[v],
        bank_kt[v],
        bank_hyst[v],
        bank_used[v],
        bank_spacing[v],
        bank_offset[v]
      };
    end
  endgenerate

  mch_track_loop u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .lp_sum_end(p_valid[14] & p_last[14]),
      .lp_sum_bank(p_bank[14]),
      .lp_acc_lo_r(acc_lo_r),
      .lp_acc_lo_i(acc_lo_i),
      .lp_acc_hi_r(acc_hi_r),
      .lp_acc_hi_i(acc_hi_i),
      .lp_bank0(bank_pack[0]),
      .lp_bank1(bank_pack[1]),
      .lp_short_start(short_start),
      .lp_bad_end(bad_end),
      .lp_event_ctx(r1_ctx),
      .lp_query_sym(r1_sym),
      .lp_drift_used(drift_used),
      .lp_drop(est_drop),
      .lp_rec_valid(est_rec_valid),
      .lp_rec_data(est_rec_data),
      .lp_cor_valid(est_cor_valid),
      .lp_cor_ctx(est_cor_ctx),
      .lp_cor_sym(est_cor_sym),
      .lp_cor_freq(est_cor_freq),
      .lp_cor_slip(est_cor_slip),
      .lp_res_valid(est_res_valid),
      .lp_res_ctx(est_res_ctx),
      .lp_res_slips(est_res_slips),
      .lp_res_stuffs(est_res_stuffs)
  );

endmodule
