// Pilot phase estimate of each data symbol from its pilot walk. Every walked bin is classified
// against the pilot lattice, and pilot bins are pre-rotated by the predicted ramp before
// mch_track_sum forms the half-band sums. The symbol's parameters are kept in two banks, so that
// one symbol's tail and the next one's head share the pipeline, and the sums go to the loop half
// at the walk's last beat. Window events of the preambles arrive from the FFT port on their own
// and update the per-context binding state.
module mch_track_est (
    clk,
    rst_n,
    est_in_take,
    est_in_data,
    est_in_bin,
    est_in_first,
    est_in_last,
    est_in_tag,
    est_in_offset,
    est_in_base,
    est_ev_short,
    est_ev_full,
    est_ev_bad,
    est_ev_ctx,
    est_ev_shift,
    est_copy,
    est_g_valid,
    est_g_ctx,
    est_g,
    est_pn_addr,
    est_pn_data,
    est_pn_set,
    est_snap_rd_en,
    est_snap_rd_addr,
    est_snap_rd_data,
    est_busy,
    est_ready,
    est_done,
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
  `include "mch_slot.vh"
  `include "mch_track.vh"

  localparam integer REC_W = MCH_TRK_ANG_W + MCH_TRK_RAMP_W + MCH_USED_W + MCH_DESC_PSPACE_W + MCH_PAT_W;

  input wire clk;
  input wire rst_n;
  input wire est_in_take;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] est_in_data;
  input wire [MCH_BIN_W-1:0] est_in_bin;
  input wire est_in_first;
  input wire est_in_last;
  input wire [MCH_TAG_W-1:0] est_in_tag;
  input wire [MCH_PAT_W-1:0] est_in_offset;
  input wire [MCH_TRK_BASE_W-1:0] est_in_base;
  input wire est_ev_short;
  input wire est_ev_full;
  input wire est_ev_bad;
  input wire [MCH_CTX_W-1:0] est_ev_ctx;
  input wire [MCH_SHIFT_W-1:0] est_ev_shift;
  /* verilator lint_off UNUSEDSIGNAL */
  // the walk's copy of the burst's fields; the pattern period is the walk's alone
  input wire [MCH_TRK_COPY_W-1:0] est_copy;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire est_g_valid;
  input wire [MCH_CTX_W-1:0] est_g_ctx;
  input wire [MCH_G_W-1:0] est_g;
  output wire [MCH_TBL_PN_AW-1:0] est_pn_addr;
  input wire [MCH_TBL_PN_DW-1:0] est_pn_data;
  output wire est_pn_set;
  output wire est_snap_rd_en;
  output wire [MCH_TRK_SNAP_AW-1:0] est_snap_rd_addr;
  input wire [MCH_TRK_SNAP_W-1:0] est_snap_rd_data;
  output wire est_busy;
  output wire est_ready;
  output wire est_done;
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
  localparam [MCH_CTX_W-1:0] FIRST_SLOT = {MCH_CTX_W{1'b0}};
  localparam integer DATA_W = MCH_CHAINS * MCH_CPLX_W;
  localparam integer PIPE = 14;
  localparam [MCH_TRK_SNAP_AW:0] SNAP_ENTRIES = MCH_TRK_SNAP_ENTRIES[MCH_TRK_SNAP_AW:0];
  localparam [MCH_TRK_EST_AW+1:0] EST_LIMIT = MCH_TRK_EST_LIMIT[MCH_TRK_EST_AW+1:0];

  // ---------------------------------------------------------------------------------------
  // per-context state
  reg [MCH_G_W-1:0] ctx_g[0:CTXN-1];
  reg [MCH_SHIFT_W-1:0] ctx_full_shift[0:CTXN-1];

  // ---------------------------------------------------------------------------------------
  // input register
  reg valid_s1;
  reg [DATA_W-1:0] data_s1;
  reg [MCH_BIN_W-1:0] bin_s1;
  reg first_s1;
  reg last_s1;
  reg [MCH_TAG_W-1:0] tag_s1;
  reg [MCH_PAT_W-1:0] offset_s1;
  reg [MCH_TRK_BASE_W-1:0] base_s1;

  wire [MCH_KIND_W-1:0] in_kind;
  wire in_data_start;
  wire [MCH_CTX_W-1:0] tag_ctx_s1;
  wire [MCH_CTX_W-1:0] ctx_s1;
  wire [MCH_KIND_W-1:0] kind_s1;
  wire [MCH_SYM_W-1:0] sym_s1;
  wire is_data_s1;
  wire start_s1;

  reg [MCH_TRK_EST_AW+1:0] outstanding;
  wire divider_busy;
  wire est_drop;

  assign in_kind = est_in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W];
  assign in_data_start = est_in_first & (in_kind == MCH_KIND_DATA);

  // the walk starts a symbol only while the dividers are free and the estimate queue has room
  assign est_busy = divider_busy | (outstanding >= EST_LIMIT);
  assign est_done = est_rec_valid | est_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= est_in_take;
    end
  end

  always @(posedge clk) begin
    data_s1 <= est_in_data;
    bin_s1 <= est_in_bin;
    first_s1 <= est_in_first;
    last_s1 <= est_in_last;
    tag_s1 <= est_in_tag;
    offset_s1 <= est_in_offset;
    base_s1 <= est_in_base;
  end

  // The per-context reads clamp tag_ctx_s1 inside their index, where synthesis can bound it.
  assign tag_ctx_s1 = tag_s1[MCH_TAG_CTX_LSB+:MCH_CTX_W];
  assign ctx_s1 = mch_slot_of(tag_ctx_s1);
  assign kind_s1 = tag_s1[MCH_TAG_KIND_LSB+:MCH_KIND_W];
  assign sym_s1 = tag_s1[MCH_TAG_SYM_LSB+:MCH_SYM_W];
  assign is_data_s1 = valid_s1 & (kind_s1 == MCH_KIND_DATA);
  assign start_s1 = is_data_s1 & first_s1;

  // estimates started and not yet taken by the output pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= {(MCH_TRK_EST_AW + 2) {1'b0}};
    end else begin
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
  reg [MCH_TRK_BASE_W-1:0] bank_base[0:1];
  reg bank_odd[0:1];
  reg [MCH_CP_W-1:0] bank_cp[0:1];
  reg [3:0] bank_kf[0:1];
  reg [3:0] bank_kt[0:1];
  reg [MCH_TRK_GAIN_W-1:0] bank_kv[0:1];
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
  reg [MCH_PAT_W-1:0] offset_hold;
  reg pattern_fresh_s2;
  reg pattern_fresh_s3;
  reg params_ready_q;

  wire [MCH_USED_W-1:0] rec_used;
  wire [MCH_DESC_PSPACE_W-1:0] rec_spacing;
  wire [MCH_CP_W-1:0] rec_cp;
  wire [MCH_NLOG2_W-1:0] nlog2_s1;
  wire [MCH_SHIFT_W-1:0] rel_shift;
  wire [MCH_TRK_DRIFT_W-1:0] drift_used;
  wire signed [MCH_TRK_RAMP_W+4:0] ramp_base;
  // the ramp is kept modulo 2^24
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_TRK_RAMP_W+12:0] ramp_scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MCH_CP_W+1:0] symbol_len;
  wire [MCH_TRK_RU_W-1:0] ru_value;
  wire [MCH_TRK_RS_W-1:0] rs_value;
  wire ru_busy;
  wire rs_busy;

  assign rec_used = est_copy[MCH_TRK_COPY_USED_LSB+:MCH_USED_W];
  assign rec_spacing = est_copy[MCH_TRK_COPY_PSPACE_LSB+:MCH_DESC_PSPACE_W];
  assign rec_cp = est_copy[MCH_TRK_COPY_CP_LSB+:MCH_CP_W];
  assign nlog2_s1 = tag_s1[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W];
  assign rel_shift = tag_s1[MCH_TAG_SHIFT_LSB+:MCH_SHIFT_W] -
      ctx_full_shift[(tag_ctx_s1 > MCH_SLOT_LAST) ? FIRST_SLOT : tag_ctx_s1];

  assign ramp_base = $signed(
      {{9{rel_shift[MCH_SHIFT_W-1]}}, rel_shift, 8'd0}
  ) - $signed(
      {{(MCH_TRK_RAMP_W + 5 - MCH_TRK_DRIFT_W) {drift_used[MCH_TRK_DRIFT_W-1]}}, drift_used}
  );
  assign ramp_scaled = {{8{ramp_base[MCH_TRK_RAMP_W+4]}}, ramp_base} << (5'd16 - {1'b0, nlog2_s1});
  assign symbol_len = ({{(MCH_CP_W + 1) {1'b0}}, 1'b1} << nlog2_s1) + {2'b00, rec_cp};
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
      .div_start(start_s1),
      .div_divisor(symbol_len),
      .div_busy(rs_busy),
      .div_quotient(rs_value)
  );

  assign est_pn_set = bank_tset[p_bank[3]];
  assign est_ready  = params_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_bank <= 1'b0;
      pattern_fresh_s2 <= 1'b0;
      pattern_fresh_s3 <= 1'b0;
      params_ready_q <= 1'b0;
    end else begin
      pattern_fresh_s2 <= start_s1;
      pattern_fresh_s3 <= pattern_fresh_s2;
      if (start_s1) begin
        sym_bank <= ~sym_bank;
      end
      // the symbol's dividers have delivered, so its sums may reach the loop
      if (start_s1) begin
        params_ready_q <= 1'b0;
      end else if (ru_done) begin
        params_ready_q <= 1'b1;
      end
    end
  end

  // lattice offset of the walked symbol, chosen by the walk
  always @(posedge clk) begin
    if (start_s1) begin
      offset_hold <= offset_s1;
    end
  end

  // the bank of the new symbol is the one the previous symbol did not use
  always @(posedge clk) begin
    if (start_s1) begin
      bank_nlog2[~sym_bank] <= nlog2_s1;
      bank_tset[~sym_bank] <= est_copy[MCH_TRK_COPY_TSET_BIT];
      bank_used[~sym_bank] <= rec_used;
      bank_spacing[~sym_bank] <= rec_spacing;
      bank_mask[~sym_bank] <= est_copy[MCH_TRK_COPY_MASK_LSB+:MCH_CHAINS];
      bank_g[~sym_bank] <= ctx_g[(tag_ctx_s1>MCH_SLOT_LAST)?FIRST_SLOT : tag_ctx_s1];
      bank_shift[~sym_bank] <= rel_shift;
      bank_drift[~sym_bank] <= drift_used;
      bank_ramp[~sym_bank] <= ramp_scaled[MCH_TRK_RAMP_W-1:0];
      bank_base[~sym_bank] <= base_s1;
      bank_odd[~sym_bank] <= sym_s1[0];
      bank_cp[~sym_bank] <= rec_cp;
      bank_kf[~sym_bank] <= est_copy[MCH_TRK_COPY_LOOP_LSB+:4];
      bank_kt[~sym_bank] <= est_copy[MCH_TRK_COPY_LOOP_LSB+8+:4];
      bank_kv[~sym_bank] <= est_copy[MCH_TRK_COPY_LOOP_LSB+12+:MCH_TRK_GAIN_W];
      bank_hyst[~sym_bank] <= est_copy[MCH_TRK_COPY_HYST_LSB+:8];
    end
    if (pattern_fresh_s3) begin
      bank_offset[sym_bank] <= offset_now;
    end
    if (is_data_s1 && last_s1) begin
      bank_tag[start_s1?~sym_bank : sym_bank] <= tag_s1;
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

  // lattice offset of the symbol, held from its first beat
  wire [MCH_DESC_PSPACE_W-1:0] spacing_now;

  assign spacing_now = bank_spacing[sym_bank];
  assign offset_now  = offset_hold;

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
  reg [DATA_W-1:0] data_s2;
  reg [MCH_BIN_W-1:0] bin_s2;
  reg [MCH_BIN_W-1:0] n_s3;
  reg first_s3;
  wire [MCH_BIN_W-1:0] n_s2;
  wire [MCH_NLOG2_W-1:0] nlog2_s2;
  // only the mask below N is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_BIN_W:0] size_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg first_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid <= {(PIPE - 1) {1'b0}};
      p_bank  <= {(PIPE - 1) {1'b0}};
      p_last  <= {(PIPE - 1) {1'b0}};
    end else begin
      p_valid <= {p_valid[PIPE-1:2], is_data_s1};
      p_bank  <= {p_bank[PIPE-1:2], start_s1 ? ~sym_bank : sym_bank};
      p_last  <= {p_last[PIPE-1:2], last_s1};
    end
  end

  always @(posedge clk) begin
    data_s2 <= data_s1;
    bin_s2 <= bin_s1;
    first_s2 <= first_s1;
    n_s3 <= n_s2;
    first_s3 <= first_s2;
  end

  assign nlog2_s2 = bank_nlog2[p_bank[2]];
  assign size_s2 = {{MCH_BIN_W{1'b0}}, 1'b1} << nlog2_s2;
  // the walk names the subcarrier itself; the reorder buffer has applied the offset
  assign n_s2 = bin_s2 & (size_s2[MCH_BIN_W-1:0] - 1'b1);

  // pilot PN bit, read with the subcarrier index
  assign est_pn_addr = n_s3[MCH_BIN_W-1:5];
  reg [4:0] pn_bit_s4;
  reg [4:0] pn_bit_s5;
  reg [PIPE:6] p_pn;

  always @(posedge clk) begin
    pn_bit_s4 <= n_s3[4:0];
    pn_bit_s5 <= pn_bit_s4;
    p_pn <= {p_pn[PIPE-1:6], est_pn_data[pn_bit_s5]};
  end

  // lattice
  wire [MCH_TRK_K_W-1:0] k_s4;
  wire [MCH_CLASS_W-1:0] class_s6;
  wire [MCH_LATTICE_W-1:0] index_s6;
  wire lower_s6;
  wire [MCH_PAT_W-1:0] offset_s3;

  assign offset_s3 = (first_s3 && pattern_fresh_s3) ? offset_now : bank_offset[p_bank[3]];

  mch_track_lattice u_lattice (
      .clk(clk),
      .lat_advance(1'b1),
      .lat_bin(n_s3),
      .lat_nlog2(bank_nlog2[p_bank[3]]),
      .lat_used(bank_used[p_bank[3]]),
      .lat_spacing(bank_spacing[p_bank[3]]),
      .lat_offset(offset_s3),
      .lat_k_s1(k_s4),
      .lat_class(class_s6),
      .lat_index(index_s6),
      .lat_lower(lower_s6)
  );

  // snapshot read of the pilot's lattice index
  wire pilot_s6;

  assign pilot_s6 = p_valid[6] & (class_s6 == MCH_CLASS_PILOT);

  // snapshot entry (64 B + 2 m + (j mod 2)) mod 3,072
  wire [MCH_TRK_SNAP_AW:0] entry_s6;
  // the wrapped entry is below 3,072, so its top bit is always clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_TRK_SNAP_AW:0] entry_wrap_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry_s6 = {1'b0, bank_base[p_bank[6]], 6'd0} +
      {{(MCH_TRK_SNAP_AW - MCH_LATTICE_W) {1'b0}}, index_s6, bank_odd[p_bank[6]]};
  assign est_snap_rd_en = pilot_s6;
  assign entry_wrap_s6 = entry_s6 - SNAP_ENTRIES;
  assign est_snap_rd_addr = (entry_s6 >= SNAP_ENTRIES) ? entry_wrap_s6[MCH_TRK_SNAP_AW-1:0] :
      entry_s6[MCH_TRK_SNAP_AW-1:0];

  reg [PIPE:7] p_pilot;
  reg [PIPE:7] p_lower;
  reg [DATA_W-1:0] snap_s9;
  reg [DATA_W-1:0] snap_s10;
  reg [DATA_W-1:0] snap_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_pilot <= {(PIPE - 6) {1'b0}};
    end else begin
      p_pilot <= {p_pilot[PIPE-1:7], pilot_s6};
    end
  end

  always @(posedge clk) begin
    p_lower  <= {p_lower[PIPE-1:7], lower_s6};
    snap_s9  <= est_snap_rd_data;
    snap_s10 <= snap_s9;
    snap_s11 <= snap_s10;
  end

  // predicted ramp at the pilot: (k r_p) mod 2^24, rounded to the table index
  // the products are kept modulo 2^24
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [MCH_TRK_K_W+MCH_TRK_HALF_W:0] ramp_lo_s5;
  reg signed [MCH_TRK_K_W+MCH_TRK_HALF_W:0] ramp_hi_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MCH_TRK_RAMP_W-1:0] ramp_s6;
  reg [MCH_TRK_IDX_W-1:0] index_s7;
  reg [MCH_TRK_RAMP_W-1:0] ramp_pred_s4;
  // the table index is the top ten bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_TRK_RAMP_W-1:0] ramp_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ramp_rounded = ramp_s6 + 24'd8192;

  always @(posedge clk) begin
    ramp_pred_s4 <= bank_ramp[p_bank[3]];
    ramp_lo_s5 <= $signed(k_s4) * $signed({1'b0, ramp_pred_s4[MCH_TRK_HALF_W-1:0]});
    ramp_hi_s5 <= $signed(k_s4) * $signed({1'b0, ramp_pred_s4[MCH_TRK_RAMP_W-1:MCH_TRK_HALF_W]});
    ramp_s6 <= ramp_lo_s5[MCH_TRK_RAMP_W-1:0] + {ramp_hi_s5[MCH_TRK_HALF_W-1:0], {MCH_TRK_HALF_W{1'b0}}};
    index_s7 <= ramp_rounded[MCH_TRK_RAMP_W-1-:MCH_TRK_IDX_W];
  end

  wire [MCH_TRK_TRIG_W-1:0] cos_s9;
  wire [MCH_TRK_TRIG_W-1:0] sin_s9;
  reg [DATA_W-1:0] data_pipe[3:9];
  wire [DATA_W-1:0] rotated_s11;

  mch_track_sincos u_sincos (
      .clk(clk),
      .sc_advance(1'b1),
      .sc_index(index_s7),
      .sc_cos(cos_s9),
      .sc_sin(sin_s9)
  );

  integer d;
  always @(posedge clk) begin
    data_pipe[3] <= data_s2;
    for (d = 4; d <= 9; d = d + 1) begin
      data_pipe[d] <= data_pipe[d-1];
    end
  end

  mch_track_rot u_rot (
      .clk(clk),
      .rot_advance(1'b1),
      .rot_in(data_pipe[9]),
      .rot_cos(cos_s9),
      .rot_sin(sin_s9),
      .rot_out(rotated_s11)
  );

  // pilot sums
  wire signed [MCH_TRK_ACC_W-1:0] acc_lo_r;
  wire signed [MCH_TRK_ACC_W-1:0] acc_lo_i;
  wire signed [MCH_TRK_ACC_W-1:0] acc_hi_r;
  wire signed [MCH_TRK_ACC_W-1:0] acc_hi_i;
  reg [PIPE:3] p_first;

  always @(posedge clk) begin
    p_first <= {p_first[PIPE-1:3], first_s2};
  end

  mch_track_sum u_sum (
      .clk(clk),
      .sum_z_s11(rotated_s11),
      .sum_h_s11(snap_s11),
      .sum_mask_s11(bank_mask[p_bank[11]]),
      .sum_add_s14(p_valid[14] & p_pilot[14]),
      .sum_start_s14(p_valid[14] & p_first[14]),
      .sum_negate_s14(p_pn[14]),
      .sum_lower_s14(p_lower[14]),
      .sum_lo_r(acc_lo_r),
      .sum_lo_i(acc_lo_i),
      .sum_hi_r(acc_hi_r),
      .sum_hi_i(acc_hi_i)
  );

  // ---------------------------------------------------------------------------------------
  // binding state: g and FULL window shift, from the preamble window events.
  // An event waits while a walk's first beat queries the loop, which shares the context port.
  wire short_start;
  wire bad_end;
  wire event_fire;
  reg event_pend_q;
  reg event_short_q;
  reg event_bad_q;
  reg [MCH_CTX_W-1:0] event_ctx_q;
  integer x;

  assign event_fire = event_pend_q & ~start_s1;
  assign short_start = event_fire & event_short_q;
  assign bad_end = event_fire & event_bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_pend_q  <= 1'b0;
      event_short_q <= 1'b0;
      event_bad_q   <= 1'b0;
      event_ctx_q   <= {MCH_CTX_W{1'b0}};
    end else if (est_ev_short || est_ev_bad) begin
      event_pend_q  <= 1'b1;
      event_short_q <= est_ev_short;
      event_bad_q   <= est_ev_bad;
      event_ctx_q   <= est_ev_ctx;
    end else if (event_fire) begin
      event_pend_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (x = 0; x < CTXN; x = x + 1) begin
        ctx_g[x] <= {MCH_G_W{1'b0}};
        ctx_full_shift[x] <= {MCH_SHIFT_W{1'b0}};
      end
    end else begin
      if (est_g_valid) begin
        ctx_g[est_g_ctx] <= est_g;
      end
      if (est_ev_full) begin
        ctx_full_shift[est_ev_ctx] <= est_ev_shift;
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
        bank_kv[v],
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
      .lp_event_ctx(event_fire ? event_ctx_q : ctx_s1),
      .lp_query_sym(sym_s1),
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
