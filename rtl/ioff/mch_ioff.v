// Integer offset search: keeps the short preamble's grid bins, correlates the
// full-band preamble's grid bins against the 19-wide v words and picks the step g
// with the largest |B(g)|. The grid store has two banks: the one holding a burst's
// short preamble is lent to the channel estimator from the FULL window's last beat
// until it pulses ioff_grid_release, and the next burst writes the other one. The
// burst's table set, chain mask and fractional offset come from one record copy
// taken at the SHORT window.
module mch_ioff (
    clk,
    rst_n,
    ioff_in_take,
    ioff_in_ready,
    ioff_in_data,
    ioff_in_bin,
    ioff_in_first,
    ioff_in_last,
    ioff_in_tag,
    ioff_v_set,
    ioff_v_addr,
    ioff_v_data,
    ioff_rec_req,
    ioff_rec_ctx,
    ioff_rec_grant,
    ioff_rec_valid,
    ioff_rec_data,
    ioff_grid_rd_en,
    ioff_grid_rd_addr,
    ioff_grid_rd_data,
    ioff_grid_release,
    ioff_g_valid,
    ioff_g_ctx,
    ioff_g,
    ioff_g_flags
);

  `include "mch_all.vh"
  `include "mch_ioff.vh"

  input wire clk;
  input wire rst_n;
  input wire ioff_in_take;
  output wire ioff_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] ioff_in_data;
  input wire [MCH_BIN_W-1:0] ioff_in_bin;
  input wire ioff_in_first;
  input wire ioff_in_last;
  input wire [MCH_TAG_W-1:0] ioff_in_tag;
  output wire ioff_v_set;
  output wire [MCH_TBL_V_AW-1:0] ioff_v_addr;
  input wire [MCH_V_W-1:0] ioff_v_data;
  output wire ioff_rec_req;
  output wire [MCH_CTX_W-1:0] ioff_rec_ctx;
  input wire ioff_rec_grant;
  input wire ioff_rec_valid;
  // only the table set, the chain mask and the fractional offset are kept
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCH_CTX_REC_W-1:0] ioff_rec_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ioff_grid_rd_en;
  input wire [MCH_GRID_W-1:0] ioff_grid_rd_addr;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] ioff_grid_rd_data;
  input wire ioff_grid_release;
  output wire ioff_g_valid;
  output wire [MCH_CTX_W-1:0] ioff_g_ctx;
  output wire [MCH_G_W-1:0] ioff_g;
  output wire [MCH_FLAGS_W-1:0] ioff_g_flags;

  localparam [MCH_NLOG2_W-1:0] NLOG2_MAX = MCH_NLOG2_MAX[MCH_NLOG2_W-1:0];

  integer c;

  // beat decode
  wire [MCH_CTX_W-1:0] in_ctx = ioff_in_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W];
  wire [MCH_KIND_W-1:0] in_kind = ioff_in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W];
  wire in_bad = ioff_in_tag[MCH_TAG_BAD_BIT];
  wire in_short = (in_kind == MCH_KIND_SHORT);
  wire in_full = (in_kind == MCH_KIND_FULL);
  wire in_grid_bin = (ioff_in_bin[MCH_IOFF_GRID_SHIFT-1:0] == {MCH_IOFF_GRID_SHIFT{1'b0}});
  wire [MCH_GRID_W-1:0] in_grid = ioff_in_bin[MCH_BIN_W-1:MCH_IOFF_GRID_SHIFT];

  wire short_write = ioff_in_take & in_short & ~in_bad & in_grid_bin;
  wire full_grid = ioff_in_take & in_full & ~in_bad & in_grid_bin;
  wire full_first = ioff_in_take & in_full & ~in_bad & ioff_in_first;
  wire full_last = ioff_in_take & in_full & ~in_bad & ioff_in_last;
  wire short_first = ioff_in_take & in_short & ioff_in_first;

  // The grid bins are the first quarter of the bit-reversed output, so the
  // search can decide as soon as the last of them is in. This puts g ahead of
  // the window's end and so ahead of every data symbol of the burst.
  wire [MCH_NLOG2_W-1:0] in_nlog2 = ioff_in_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W];
  wire [MCH_GRID_W-1:0] grid_final = MCH_IOFF_GRID_FULL >> (NLOG2_MAX - in_nlog2);
  reg [MCH_GRID_W-1:0] grid_count_q;
  wire grid_last = full_grid & ~ioff_in_first & (grid_count_q == grid_final);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_count_q <= {MCH_GRID_W{1'b0}};
    end else if (full_first) begin
      grid_count_q <= {{(MCH_GRID_W - 1) {1'b0}}, full_grid};
    end else if (full_grid) begin
      grid_count_q <= grid_count_q + 1'b1;
    end
  end

  wire copy_ready;

  // grid store lending
  reg [1:0] bank_held_q;
  reg lent_bank_q;
  wire own_bank = ~lent_bank_q;
  wire own_held = bank_held_q[own_bank];

  // A SHORT window waits for its bank, a FULL window for its burst's record.
  assign ioff_in_ready = ~(in_short & own_held) & ~(in_full & ioff_in_first & ~copy_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_held_q <= 2'b00;
      lent_bank_q <= 1'b1;
    end else begin
      if (ioff_grid_release) begin
        bank_held_q[lent_bank_q] <= 1'b0;
      end
      if (full_last) begin
        bank_held_q[own_bank] <= 1'b1;
        lent_bank_q <= own_bank;
      end
    end
  end

  // burst fields: one copy, taken at the SHORT window and replaced by the next one
  localparam integer CopyTsetBit = 0;
  localparam integer CopyMaskLsb = CopyTsetBit + 1;
  localparam integer CopyFracLsb = CopyMaskLsb + MCH_CHAINS;
  localparam integer CopyW = CopyFracLsb + MCH_FRAC_W;

  wire copy_full;
  wire [CopyW-1:0] copy_fields;
  wire [CopyW-1:0] copy_head;
  wire copy_tset;
  wire [MCH_CHAINS-1:0] copy_mask;
  wire [MCH_FRAC_W-1:0] copy_frac;

  assign copy_fields = {
    ioff_rec_data[MCH_BIND_FRAC_LSB+:MCH_FRAC_W],
    ioff_rec_data[MCH_CTX_DESC_LSB+MCH_DESC_CHAINS_LSB+:MCH_CHAINS],
    ioff_rec_data[MCH_CTX_DESC_LSB+MCH_DESC_TSET_BIT]
  };

  mch_rec_client #(
      .DEPTH  (1),
      .FIELD_W(CopyW)
  ) u_copy (
      .clk(clk),
      .rst_n(rst_n),
      .rec_take(short_first),
      .rec_take_ctx(in_ctx),
      .rec_req(ioff_rec_req),
      .rec_ctx(ioff_rec_ctx),
      .rec_grant(ioff_rec_grant),
      .rec_valid(ioff_rec_valid),
      .rec_fields(copy_fields),
      .rec_ready(copy_ready),
      .rec_head(copy_head),
      .rec_pop(short_first & copy_full),
      .rec_full(copy_full),
      // the burst's slot is known from its beats, and the queue of one never waits
      /* verilator lint_off PINCONNECTEMPTY */
      .rec_head_ctx(),
      .rec_empty(),
      .rec_pending()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign copy_tset = copy_head[CopyTsetBit];
  assign copy_mask = copy_head[CopyMaskLsb+:MCH_CHAINS];
  assign copy_frac = copy_head[CopyFracLsb+:MCH_FRAC_W];

  // grid store banks
  // The unit uses its own bank and the estimator the lent one. The read data is
  // picked by the present banks, which never change within a read's latency,
  // because they swap only at a FULL window's last beat.
  wire own_en = short_write | full_grid;
  wire [MCH_IOFF_GRID_WORD_W-1:0] bank_rdata[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_grid_bank
      wire bank_own = (own_bank == b);

      mch_ram_sp #(
          .DEPTH(MCH_IOFF_GRID_DEPTH),
          .WIDTH(MCH_IOFF_GRID_WORD_W),
          .AW(MCH_GRID_W)
      ) u_grid_store (
          .clk(clk),
          .ram_en(bank_own ? own_en : ioff_grid_rd_en),
          .ram_we(bank_own & short_write),
          .ram_addr(bank_own ? in_grid : ioff_grid_rd_addr),
          .ram_wdata(ioff_in_data),
          .ram_rdata(bank_rdata[b])
      );
    end
  endgenerate

  wire [MCH_IOFF_GRID_WORD_W-1:0] grid_rdata = bank_rdata[own_bank];

  assign ioff_grid_rd_data = bank_rdata[lent_bank_q];

  // v table read
  assign ioff_v_set = copy_tset;
  assign ioff_v_addr = in_grid;

  // delay the full-band beat to meet the reads
  reg [1:0] full_vld_q;
  reg [2*MCH_IOFF_GRID_WORD_W-1:0] y2_dly_q;
  reg [MCH_IOFF_PIPE+1:0] last_dly_q;
  reg [MCH_CTX_W-1:0] full_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_vld_q <= 2'b00;
      last_dly_q <= {(MCH_IOFF_PIPE + 2) {1'b0}};
      full_ctx_q <= {MCH_CTX_W{1'b0}};
    end else begin
      full_vld_q <= {full_vld_q[0], full_grid};
      last_dly_q <= {last_dly_q[MCH_IOFF_PIPE:0], grid_last};
      if (full_first) begin
        full_ctx_q <= in_ctx;
      end
    end
  end

  always @(posedge clk) begin
    y2_dly_q <= {y2_dly_q[MCH_IOFF_GRID_WORD_W-1:0], ioff_in_data};
  end

  // stage 3: operands
  reg vld_s3;
  reg [MCH_IOFF_GRID_WORD_W-1:0] y1_s3;
  reg [MCH_IOFF_GRID_WORD_W-1:0] y2_s3;
  reg [MCH_V_W-1:0] v_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s3 <= 1'b0;
    end else begin
      vld_s3 <= full_vld_q[1];
    end
  end

  always @(posedge clk) begin
    y1_s3 <= grid_rdata;
    y2_s3 <= y2_dly_q[2*MCH_IOFF_GRID_WORD_W-1:MCH_IOFF_GRID_WORD_W];
    v_s3  <= ioff_v_data;
  end

  // stage 4: products Y1 * conj(Y2)
  reg vld_s4;
  reg [MCH_V_W-1:0] v_s4;
  reg signed [2*MCH_FFT_W-1:0] rr_s4[0:MCH_CHAINS-1];
  reg signed [2*MCH_FFT_W-1:0] ii_s4[0:MCH_CHAINS-1];
  reg signed [2*MCH_FFT_W-1:0] ir_s4[0:MCH_CHAINS-1];
  reg signed [2*MCH_FFT_W-1:0] ri_s4[0:MCH_CHAINS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s4 <= 1'b0;
    end else begin
      vld_s4 <= vld_s3;
    end
  end

  always @(posedge clk) begin
    v_s4 <= v_s3;
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin
      rr_s4[c] <= $signed(y1_s3[c*MCH_CPLX_W+:MCH_FFT_W]) * $signed(y2_s3[c*MCH_CPLX_W+:MCH_FFT_W]);
      ii_s4[c] <= $signed(
          y1_s3[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W]
      ) * $signed(
          y2_s3[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W]
      );
      ir_s4[c] <= $signed(
          y1_s3[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W]
      ) * $signed(
          y2_s3[c*MCH_CPLX_W+:MCH_FFT_W]
      );
      ri_s4[c] <= $signed(
          y1_s3[c*MCH_CPLX_W+:MCH_FFT_W]
      ) * $signed(
          y2_s3[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W]
      );
    end
  end

  // stage 5: per-chain products, masked
  reg vld_s5;
  reg [MCH_V_W-1:0] v_s5;
  reg signed [MCH_IOFF_PROD_W-1:0] re_s5[0:MCH_CHAINS-1];
  reg signed [MCH_IOFF_PROD_W-1:0] im_s5[0:MCH_CHAINS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s5 <= 1'b0;
    end else begin
      vld_s5 <= vld_s4;
    end
  end

  always @(posedge clk) begin
    v_s5 <= v_s4;
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin
      if (copy_mask[c]) begin
        re_s5[c] <= {rr_s4[c][2*MCH_FFT_W-1], rr_s4[c]} + {ii_s4[c][2*MCH_FFT_W-1], ii_s4[c]};
        im_s5[c] <= {ir_s4[c][2*MCH_FFT_W-1], ir_s4[c]} - {ri_s4[c][2*MCH_FFT_W-1], ri_s4[c]};
      end else begin
        re_s5[c] <= {MCH_IOFF_PROD_W{1'b0}};
        im_s5[c] <= {MCH_IOFF_PROD_W{1'b0}};
      end
    end
  end

  // stage 6: chain pairs
  reg vld_s6;
  reg [MCH_V_W-1:0] v_s6;
  reg signed [MCH_IOFF_PAIR_W-1:0] re0_s6;
  reg signed [MCH_IOFF_PAIR_W-1:0] re1_s6;
  reg signed [MCH_IOFF_PAIR_W-1:0] im0_s6;
  reg signed [MCH_IOFF_PAIR_W-1:0] im1_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s6 <= 1'b0;
    end else begin
      vld_s6 <= vld_s5;
    end
  end

  always @(posedge clk) begin
    v_s6 <= v_s5;
    re0_s6 <= {{(MCH_IOFF_PAIR_W - MCH_IOFF_PROD_W) {re_s5[0][MCH_IOFF_PROD_W-1]}}, re_s5[0]} +
        {{(MCH_IOFF_PAIR_W - MCH_IOFF_PROD_W) {re_s5[1][MCH_IOFF_PROD_W-1]}}, re_s5[1]};
    re1_s6 <= {{(MCH_IOFF_PAIR_W - MCH_IOFF_PROD_W) {re_s5[2][MCH_IOFF_PROD_W-1]}}, re_s5[2]} +
        {{(MCH_IOFF_PAIR_W - MCH_IOFF_PROD_W) {re_s5[3][MCH_IOFF_PROD_W-1]}}, re_s5[3]};
    im0_s6 <= {{(MCH_IOFF_PAIR_W - MCH_IOFF_PROD_W) {im_s5[0][MCH_IOFF_PROD_W-1]}}, im_s5[0]} +
        {{(MCH_IOFF_PAIR_W - MCH_IOFF_PROD_W) {im_s5[1][MCH_IOFF_PROD_W-1]}}, im_s5[1]};
    im1_s6 <= {{(MCH_IOFF_PAIR_W - MCH_IOFF_PROD_W) {im_s5[2][MCH_IOFF_PROD_W-1]}}, im_s5[2]} +
        {{(MCH_IOFF_PAIR_W - MCH_IOFF_PROD_W) {im_s5[3][MCH_IOFF_PROD_W-1]}}, im_s5[3]};
  end

  // stage 7: Z = sum >> 6
  reg vld_s7;
  reg [MCH_IOFF_HYP*MCH_IOFF_TURNS-1:0] turn_s7;
  reg signed [MCH_IOFF_Z_W-1:0] zre_s7;
  reg signed [MCH_IOFF_Z_W-1:0] zim_s7;
  // The low bits fall away in the shift to 29 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MCH_IOFF_PAIR_W-1:0] zre_full = re0_s6 + re1_s6;
  wire signed [MCH_IOFF_PAIR_W-1:0] zim_full = im0_s6 + im1_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s7 <= 1'b0;
    end else begin
      vld_s7 <= vld_s6;
    end
  end

  // The V codes are decoded one stage early, so that the decode and its fanout
  // of 58 bits per hypothesis stay off the accumulators' carry chains.
  always @(posedge clk) begin
    for (c = 0; c < MCH_IOFF_HYP; c = c + 1) begin
      turn_s7[c*MCH_IOFF_TURNS+:MCH_IOFF_TURNS] <= MCH_IOFF_TURN_ONE << v_s6[c*MCH_IOFF_CODE_W+:MCH_IOFF_CODE_W];
    end
    zre_s7 <= zre_full[MCH_IOFF_PAIR_W-1:MCH_IOFF_Z_SHIFT];
    zim_s7 <= zim_full[MCH_IOFF_PAIR_W-1:MCH_IOFF_Z_SHIFT];
  end

  // hypotheses B(g) += Z * conj(j^code)
  reg signed [MCH_IOFF_ACC_W-1:0] acc_re_q[0:MCH_IOFF_HYP-1];
  reg signed [MCH_IOFF_ACC_W-1:0] acc_im_q[0:MCH_IOFF_HYP-1];
  wire [MCH_IOFF_Z_W-1:0] neg_zre = ~zre_s7 + 1'b1;
  wire [MCH_IOFF_Z_W-1:0] neg_zim = ~zim_s7 + 1'b1;

  genvar hyp;
  generate
    for (hyp = 0; hyp < MCH_IOFF_HYP; hyp = hyp + 1) begin : g_hyp
      wire [MCH_IOFF_TURNS-1:0] turn = turn_s7[hyp*MCH_IOFF_TURNS+:MCH_IOFF_TURNS];
      wire [MCH_IOFF_Z_W-1:0] rot_re = ({MCH_IOFF_Z_W{turn[MCH_IOFF_TURN_0]}} & zre_s7) |
          ({MCH_IOFF_Z_W{turn[MCH_IOFF_TURN_1]}} & zim_s7) |
          ({MCH_IOFF_Z_W{turn[MCH_IOFF_TURN_2]}} & neg_zre) |
          ({MCH_IOFF_Z_W{turn[MCH_IOFF_TURN_3]}} & neg_zim);
      wire [MCH_IOFF_Z_W-1:0] rot_im = ({MCH_IOFF_Z_W{turn[MCH_IOFF_TURN_0]}} & zim_s7) |
          ({MCH_IOFF_Z_W{turn[MCH_IOFF_TURN_1]}} & neg_zre) |
          ({MCH_IOFF_Z_W{turn[MCH_IOFF_TURN_2]}} & neg_zim) |
          ({MCH_IOFF_Z_W{turn[MCH_IOFF_TURN_3]}} & zre_s7);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_re_q[hyp] <= {MCH_IOFF_ACC_W{1'b0}};
          acc_im_q[hyp] <= {MCH_IOFF_ACC_W{1'b0}};
        end else if (full_first) begin
          acc_re_q[hyp] <= {MCH_IOFF_ACC_W{1'b0}};
          acc_im_q[hyp] <= {MCH_IOFF_ACC_W{1'b0}};
        end else if (vld_s7) begin
          acc_re_q[hyp] <= acc_re_q[hyp] +
              {{(MCH_IOFF_ACC_W - MCH_IOFF_Z_W) {rot_re[MCH_IOFF_Z_W-1]}}, rot_re};
          acc_im_q[hyp] <= acc_im_q[hyp] +
              {{(MCH_IOFF_ACC_W - MCH_IOFF_Z_W) {rot_im[MCH_IOFF_Z_W-1]}}, rot_im};
        end
      end
    end
  endgenerate

  // argmax scan, one hypothesis a cycle
  reg scan_run_q;
  reg [MCH_IOFF_HYP_W-1:0] scan_idx_q;
  reg scan_vld_s1;
  reg scan_last_s1;
  reg [MCH_IOFF_HYP_W-1:0] scan_idx_s1;
  reg signed [MCH_IOFF_ACC_W-1:0] scan_re_s1;
  reg signed [MCH_IOFF_ACC_W-1:0] scan_im_s1;
  reg scan_vld_s2;
  reg scan_last_s2;
  reg [MCH_IOFF_HYP_W-1:0] scan_idx_s2;
  reg [MCH_IOFF_ACC_W-1:0] scan_are_s2;
  reg [MCH_IOFF_ACC_W-1:0] scan_aim_s2;
  reg scan_vld_s3;
  reg scan_last_s3;
  reg [MCH_IOFF_HYP_W-1:0] scan_idx_s3;
  reg [MCH_IOFF_MET_W-1:0] scan_met_s3;
  reg [MCH_IOFF_MET_W-1:0] best_met_q;
  reg [MCH_IOFF_HYP_W-1:0] best_idx_q;
  reg best_any_q;
  reg done_q;

  wire scan_start = last_dly_q[MCH_IOFF_PIPE];
  reg signed [MCH_IOFF_ACC_W-1:0] scan_re;
  reg signed [MCH_IOFF_ACC_W-1:0] scan_im;

  // hypothesis select
  always @(*) begin
    scan_re = {MCH_IOFF_ACC_W{1'b0}};
    scan_im = {MCH_IOFF_ACC_W{1'b0}};
    for (c = 0; c < MCH_IOFF_HYP; c = c + 1) begin
      if (scan_idx_q == c[MCH_IOFF_HYP_W-1:0]) begin
        scan_re = acc_re_q[c];
        scan_im = acc_im_q[c];
      end
    end
  end
  wire [MCH_IOFF_ACC_W-1:0] abs_re = scan_re_s1[MCH_IOFF_ACC_W-1] ? (~scan_re_s1 + 1'b1) : scan_re_s1;
  wire [MCH_IOFF_ACC_W-1:0] abs_im = scan_im_s1[MCH_IOFF_ACC_W-1] ? (~scan_im_s1 + 1'b1) : scan_im_s1;
  wire re_big = (scan_are_s2 >= scan_aim_s2);
  wire [MCH_IOFF_ACC_W-1:0] met_max = re_big ? scan_are_s2 : scan_aim_s2;
  wire [MCH_IOFF_ACC_W-2:0] met_half = re_big ? scan_aim_s2[MCH_IOFF_ACC_W-1:1] : scan_are_s2[MCH_IOFF_ACC_W-1:1];
  wire take_best = scan_vld_s3 & (~best_any_q | (scan_met_s3 > best_met_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_run_q   <= 1'b0;
      scan_idx_q   <= {MCH_IOFF_HYP_W{1'b0}};
      scan_vld_s1  <= 1'b0;
      scan_last_s1 <= 1'b0;
      scan_idx_s1  <= {MCH_IOFF_HYP_W{1'b0}};
      scan_re_s1   <= {MCH_IOFF_ACC_W{1'b0}};
      scan_im_s1   <= {MCH_IOFF_ACC_W{1'b0}};
      scan_vld_s2  <= 1'b0;
      scan_last_s2 <= 1'b0;
      scan_idx_s2  <= {MCH_IOFF_HYP_W{1'b0}};
      scan_are_s2  <= {MCH_IOFF_ACC_W{1'b0}};
      scan_aim_s2  <= {MCH_IOFF_ACC_W{1'b0}};
      scan_vld_s3  <= 1'b0;
      scan_last_s3 <= 1'b0;
      scan_idx_s3  <= {MCH_IOFF_HYP_W{1'b0}};
      scan_met_s3  <= {MCH_IOFF_MET_W{1'b0}};
      best_met_q   <= {MCH_IOFF_MET_W{1'b0}};
      best_idx_q   <= {MCH_IOFF_HYP_W{1'b0}};
      best_any_q   <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      if (scan_start) begin
        scan_run_q <= 1'b1;
        scan_idx_q <= {MCH_IOFF_HYP_W{1'b0}};
      end else if (scan_run_q) begin
        if (scan_idx_q == MCH_IOFF_HYP_LAST) begin
          scan_run_q <= 1'b0;
        end
        scan_idx_q <= scan_idx_q + 1'b1;
      end

      scan_vld_s1  <= scan_run_q;
      scan_last_s1 <= scan_run_q & (scan_idx_q == MCH_IOFF_HYP_LAST);
      scan_idx_s1  <= scan_idx_q;
      scan_re_s1   <= scan_re;
      scan_im_s1   <= scan_im;

      scan_vld_s2  <= scan_vld_s1;
      scan_last_s2 <= scan_last_s1;
      scan_idx_s2  <= scan_idx_s1;
      scan_are_s2  <= abs_re;
      scan_aim_s2  <= abs_im;

      scan_vld_s3  <= scan_vld_s2;
      scan_last_s3 <= scan_last_s2;
      scan_idx_s3  <= scan_idx_s2;
      scan_met_s3  <= {1'b0, met_max} + {2'b00, met_half};

      if (scan_start) begin
        best_any_q <= 1'b0;
      end else if (take_best) begin
        best_any_q <= 1'b1;
        best_met_q <= scan_met_s3;
        best_idx_q <= scan_idx_s3;
      end
      done_q <= scan_vld_s3 & scan_last_s3;
    end
  end

  // result
  wire [MCH_G_W-1:0] g_value = best_idx_q - MCH_IOFF_G_BIAS;
  wire signed [MCH_IOFF_TOTAL_W-1:0] frac_ext = {
    {(MCH_IOFF_TOTAL_W - MCH_FRAC_W) {copy_frac[MCH_FRAC_W-1]}}, copy_frac
  };
  wire signed [MCH_IOFF_TOTAL_W-1:0] g_ext = {
    g_value[MCH_G_W-1], g_value, {MCH_IOFF_G_SHIFT{1'b0}}
  };
  wire signed [MCH_IOFF_TOTAL_W-1:0] total = frac_ext + g_ext;
  wire g_edge = (best_idx_q == {MCH_IOFF_HYP_W{1'b0}}) | (best_idx_q == MCH_IOFF_HYP_LAST);
  wire out_range = (total > MCH_IOFF_OFFSET_HIGH) | (total < MCH_IOFF_OFFSET_LOW);

  reg g_valid_q;
  reg [MCH_G_W-1:0] g_q;
  reg [MCH_FLAGS_W-1:0] g_flags_q;
  reg [MCH_CTX_W-1:0] g_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g_valid_q <= 1'b0;
      g_q <= {MCH_G_W{1'b0}};
      g_flags_q <= {MCH_FLAGS_W{1'b0}};
      g_ctx_q <= {MCH_CTX_W{1'b0}};
    end else begin
      g_valid_q <= done_q;
      if (done_q) begin
        g_q <= g_value;
        g_ctx_q <= full_ctx_q;
        g_flags_q <= {MCH_FLAGS_W{1'b0}};
        g_flags_q[MCH_FLAG_G_EDGE] <= g_edge;
        g_flags_q[MCH_FLAG_OFFSET_RANGE] <= out_range;
      end
    end
  end

  assign ioff_g_valid = g_valid_q;
  assign ioff_g_ctx = g_ctx_q;
  assign ioff_g = g_q;
  assign ioff_g_flags = g_flags_q;

endmodule
