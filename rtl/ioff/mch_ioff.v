// Integer offset search: keeps the short preamble's grid bins, correlates the
// full-band preamble's grid bins against the 19-wide v words and picks the step g
// with the largest |B(g)|. The grid store is lent to the channel estimator from
// the decision until it pulses ioff_grid_release.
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
    ioff_ctx_id,
    ioff_ctx_rec,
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
  output wire [MCH_CTX_W-1:0] ioff_ctx_id;
  input wire [MCH_CTX_REC_W-1:0] ioff_ctx_rec;
  input wire ioff_grid_rd_en;
  input wire [MCH_GRID_W-1:0] ioff_grid_rd_addr;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] ioff_grid_rd_data;
  input wire ioff_grid_release;
  output wire ioff_g_valid;
  output wire [MCH_CTX_W-1:0] ioff_g_ctx;
  output wire [MCH_G_W-1:0] ioff_g;
  output wire [MCH_FLAGS_W-1:0] ioff_g_flags;

  integer c;

  // beat decode
  wire [MCH_CTX_W-1:0] in_ctx = ioff_in_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W];
  wire [MCH_KIND_W-1:0] in_kind = ioff_in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W];
  wire in_bad = ioff_in_tag[MCH_TAG_BAD_BIT];
  wire in_short = (in_kind == MCH_KIND_SHORT);
  wire in_full = (in_kind == MCH_KIND_FULL);
  wire in_grid_bin = (ioff_in_bin[1:0] == 2'd0);
  wire [MCH_GRID_W-1:0] in_grid = ioff_in_bin[MCH_BIN_W-1:2];

  wire short_write = ioff_in_take & in_short & ~in_bad & in_grid_bin;
  wire full_grid = ioff_in_take & in_full & ~in_bad & in_grid_bin;
  wire full_first = ioff_in_take & in_full & ~in_bad & ioff_in_first;
  wire full_last = ioff_in_take & in_full & ~in_bad & ioff_in_last;
  wire short_first = ioff_in_take & in_short & ioff_in_first;

  // The grid bins are the first quarter of the bit-reversed output, so the
  // search can decide as soon as the last of them is in. This puts g ahead of
  // the window's end and so ahead of every data symbol of the burst.
  wire [MCH_NLOG2_W-1:0] in_nlog2 = ioff_in_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W];
  wire [MCH_GRID_W-1:0] grid_final = MCH_IOFF_GRID_FULL >> (4'd12 - in_nlog2);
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

  reg grid_held_q;

  assign ioff_in_ready = ~(in_short & grid_held_q);

  // grid store lending
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_held_q <= 1'b0;
    end else if (full_last) begin
      grid_held_q <= 1'b1;
    end else if (ioff_grid_release) begin
      grid_held_q <= 1'b0;
    end
  end

  // burst context, latched from the short preamble
  reg short_first_d1_q;
  reg tset_q;
  reg [MCH_CHAINS-1:0] mask_q;
  reg [MCH_FRAC_W-1:0] frac_q;

  assign ioff_ctx_id = in_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_first_d1_q <= 1'b0;
      tset_q <= 1'b0;
      mask_q <= {MCH_CHAINS{1'b0}};
      frac_q <= {MCH_FRAC_W{1'b0}};
    end else begin
      short_first_d1_q <= short_first;
      if (short_first_d1_q) begin
        tset_q <= ioff_ctx_rec[MCH_CTX_DESC_LSB+MCH_DESC_TSET_BIT];
        mask_q <= ioff_ctx_rec[MCH_CTX_DESC_LSB+MCH_DESC_CHAINS_LSB+:MCH_CHAINS];
        frac_q <= ioff_ctx_rec[MCH_BIND_FRAC_LSB+:MCH_FRAC_W];
      end
    end
  end

  // grid store port
  wire grid_en = short_write | full_grid | ioff_grid_rd_en;
  wire [MCH_GRID_W-1:0] grid_addr = (short_write | full_grid) ? in_grid : ioff_grid_rd_addr;
  wire [MCH_IOFF_GRID_WORD_W-1:0] grid_rdata;

  mch_ram_sp #(
      .DEPTH(MCH_IOFF_GRID_DEPTH),
      .WIDTH(MCH_IOFF_GRID_WORD_W),
      .AW(MCH_GRID_W)
  ) u_grid_store (
      .clk(clk),
      .ram_en(grid_en),
      .ram_we(short_write),
      .ram_addr(grid_addr),
      .ram_wdata(ioff_in_data),
      .ram_rdata(grid_rdata)
  );

  assign ioff_grid_rd_data = grid_rdata;

  // v table read
  assign ioff_v_set = tset_q;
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
  reg s3_vld_q;
  reg [MCH_IOFF_GRID_WORD_W-1:0] s3_y1_q;
  reg [MCH_IOFF_GRID_WORD_W-1:0] s3_y2_q;
  reg [MCH_V_W-1:0] s3_v_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_vld_q <= 1'b0;
    end else begin
      s3_vld_q <= full_vld_q[1];
    end
  end

  always @(posedge clk) begin
    s3_y1_q <= grid_rdata;
    s3_y2_q <= y2_dly_q[2*MCH_IOFF_GRID_WORD_W-1:MCH_IOFF_GRID_WORD_W];
    s3_v_q  <= ioff_v_data;
  end

  // stage 4: products Y1 * conj(Y2)
  reg s4_vld_q;
  reg [MCH_V_W-1:0] s4_v_q;
  reg signed [2*MCH_FFT_W-1:0] s4_rr_q[0:MCH_CHAINS-1];
  reg signed [2*MCH_FFT_W-1:0] s4_ii_q[0:MCH_CHAINS-1];
  reg signed [2*MCH_FFT_W-1:0] s4_ir_q[0:MCH_CHAINS-1];
  reg signed [2*MCH_FFT_W-1:0] s4_ri_q[0:MCH_CHAINS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_vld_q <= 1'b0;
    end else begin
      s4_vld_q <= s3_vld_q;
    end
  end

  always @(posedge clk) begin
    s4_v_q <= s3_v_q;
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin
      s4_rr_q[c] <= $signed(
          s3_y1_q[c*MCH_CPLX_W+:MCH_FFT_W]
      ) * $signed(
          s3_y2_q[c*MCH_CPLX_W+:MCH_FFT_W]
      );
      s4_ii_q[c] <= $signed(
          s3_y1_q[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W]
      ) * $signed(
          s3_y2_q[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W]
      );
      s4_ir_q[c] <= $signed(
          s3_y1_q[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W]
      ) * $signed(
          s3_y2_q[c*MCH_CPLX_W+:MCH_FFT_W]
      );
      s4_ri_q[c] <= $signed(
          s3_y1_q[c*MCH_CPLX_W+:MCH_FFT_W]
      ) * $signed(
          s3_y2_q[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W]
      );
    end
  end

  // stage 5: per-chain products, masked
  reg s5_vld_q;
  reg [MCH_V_W-1:0] s5_v_q;
  reg signed [MCH_IOFF_PROD_W-1:0] s5_re_q[0:MCH_CHAINS-1];
  reg signed [MCH_IOFF_PROD_W-1:0] s5_im_q[0:MCH_CHAINS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_vld_q <= 1'b0;
    end else begin
      s5_vld_q <= s4_vld_q;
    end
  end

  always @(posedge clk) begin
    s5_v_q <= s4_v_q;
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin
      if (mask_q[c]) begin
        s5_re_q[c] <= {s4_rr_q[c][2*MCH_FFT_W-1], s4_rr_q[c]} +
            {s4_ii_q[c][2*MCH_FFT_W-1], s4_ii_q[c]};
        s5_im_q[c] <= {s4_ir_q[c][2*MCH_FFT_W-1], s4_ir_q[c]} -
            {s4_ri_q[c][2*MCH_FFT_W-1], s4_ri_q[c]};
      end else begin
        s5_re_q[c] <= {MCH_IOFF_PROD_W{1'b0}};
        s5_im_q[c] <= {MCH_IOFF_PROD_W{1'b0}};
      end
    end
  end

  // stage 6: chain pairs
  reg s6_vld_q;
  reg [MCH_V_W-1:0] s6_v_q;
  reg signed [MCH_IOFF_PAIR_W-1:0] s6_re0_q;
  reg signed [MCH_IOFF_PAIR_W-1:0] s6_re1_q;
  reg signed [MCH_IOFF_PAIR_W-1:0] s6_im0_q;
  reg signed [MCH_IOFF_PAIR_W-1:0] s6_im1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_vld_q <= 1'b0;
    end else begin
      s6_vld_q <= s5_vld_q;
    end
  end

  always @(posedge clk) begin
    s6_v_q <= s5_v_q;
    s6_re0_q <= {{2{s5_re_q[0][MCH_IOFF_PROD_W-1]}}, s5_re_q[0]} +
        {{2{s5_re_q[1][MCH_IOFF_PROD_W-1]}}, s5_re_q[1]};
    s6_re1_q <= {{2{s5_re_q[2][MCH_IOFF_PROD_W-1]}}, s5_re_q[2]} +
        {{2{s5_re_q[3][MCH_IOFF_PROD_W-1]}}, s5_re_q[3]};
    s6_im0_q <= {{2{s5_im_q[0][MCH_IOFF_PROD_W-1]}}, s5_im_q[0]} +
        {{2{s5_im_q[1][MCH_IOFF_PROD_W-1]}}, s5_im_q[1]};
    s6_im1_q <= {{2{s5_im_q[2][MCH_IOFF_PROD_W-1]}}, s5_im_q[2]} +
        {{2{s5_im_q[3][MCH_IOFF_PROD_W-1]}}, s5_im_q[3]};
  end

  // stage 7: Z = sum >> 6
  reg s7_vld_q;
  reg [MCH_V_W-1:0] s7_v_q;
  reg signed [MCH_IOFF_Z_W-1:0] s7_zre_q;
  reg signed [MCH_IOFF_Z_W-1:0] s7_zim_q;
  // The low bits fall away in the shift to 29 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MCH_IOFF_PAIR_W-1:0] zre_full = s6_re0_q + s6_re1_q;
  wire signed [MCH_IOFF_PAIR_W-1:0] zim_full = s6_im0_q + s6_im1_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_vld_q <= 1'b0;
    end else begin
      s7_vld_q <= s6_vld_q;
    end
  end

  always @(posedge clk) begin
    s7_v_q   <= s6_v_q;
    s7_zre_q <= zre_full[MCH_IOFF_PAIR_W-1:MCH_IOFF_Z_SHIFT];
    s7_zim_q <= zim_full[MCH_IOFF_PAIR_W-1:MCH_IOFF_Z_SHIFT];
  end

  // hypotheses B(g) += Z * conj(j^code)
  reg signed [MCH_IOFF_ACC_W-1:0] acc_re_q[0:MCH_IOFF_HYP-1];
  reg signed [MCH_IOFF_ACC_W-1:0] acc_im_q[0:MCH_IOFF_HYP-1];
  wire [MCH_IOFF_Z_W-1:0] neg_zre = ~s7_zre_q + 1'b1;
  wire [MCH_IOFF_Z_W-1:0] neg_zim = ~s7_zim_q + 1'b1;

  genvar hyp;
  generate
    for (hyp = 0; hyp < MCH_IOFF_HYP; hyp = hyp + 1) begin : g_hyp
      reg [MCH_IOFF_Z_W-1:0] rot_re;
      reg [MCH_IOFF_Z_W-1:0] rot_im;

      always @(*) begin
        case (s7_v_q[2*hyp+:2])
          2'd0: begin
            rot_re = s7_zre_q;
            rot_im = s7_zim_q;
          end
          2'd1: begin
            rot_re = s7_zim_q;
            rot_im = neg_zre;
          end
          2'd2: begin
            rot_re = neg_zre;
            rot_im = neg_zim;
          end
          default: begin
            rot_re = neg_zim;
            rot_im = s7_zre_q;
          end
        endcase
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc_re_q[hyp] <= {MCH_IOFF_ACC_W{1'b0}};
          acc_im_q[hyp] <= {MCH_IOFF_ACC_W{1'b0}};
        end else if (full_first) begin
          acc_re_q[hyp] <= {MCH_IOFF_ACC_W{1'b0}};
          acc_im_q[hyp] <= {MCH_IOFF_ACC_W{1'b0}};
        end else if (s7_vld_q) begin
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
  reg sa_vld_q;
  reg sa_last_q;
  reg [MCH_IOFF_HYP_W-1:0] sa_idx_q;
  reg signed [MCH_IOFF_ACC_W-1:0] sa_re_q;
  reg signed [MCH_IOFF_ACC_W-1:0] sa_im_q;
  reg sb_vld_q;
  reg sb_last_q;
  reg [MCH_IOFF_HYP_W-1:0] sb_idx_q;
  reg [MCH_IOFF_ACC_W-1:0] sb_are_q;
  reg [MCH_IOFF_ACC_W-1:0] sb_aim_q;
  reg sc_vld_q;
  reg sc_last_q;
  reg [MCH_IOFF_HYP_W-1:0] sc_idx_q;
  reg [MCH_IOFF_MET_W-1:0] sc_met_q;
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
  wire [MCH_IOFF_ACC_W-1:0] abs_re = sa_re_q[MCH_IOFF_ACC_W-1] ? (~sa_re_q + 1'b1) : sa_re_q;
  wire [MCH_IOFF_ACC_W-1:0] abs_im = sa_im_q[MCH_IOFF_ACC_W-1] ? (~sa_im_q + 1'b1) : sa_im_q;
  wire re_big = (sb_are_q >= sb_aim_q);
  wire [MCH_IOFF_ACC_W-1:0] met_max = re_big ? sb_are_q : sb_aim_q;
  wire [MCH_IOFF_ACC_W-2:0] met_half = re_big ? sb_aim_q[MCH_IOFF_ACC_W-1:1] : sb_are_q[MCH_IOFF_ACC_W-1:1];
  wire take_best = sc_vld_q & (~best_any_q | (sc_met_q > best_met_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_run_q <= 1'b0;
      scan_idx_q <= {MCH_IOFF_HYP_W{1'b0}};
      sa_vld_q   <= 1'b0;
      sa_last_q  <= 1'b0;
      sa_idx_q   <= {MCH_IOFF_HYP_W{1'b0}};
      sa_re_q    <= {MCH_IOFF_ACC_W{1'b0}};
      sa_im_q    <= {MCH_IOFF_ACC_W{1'b0}};
      sb_vld_q   <= 1'b0;
      sb_last_q  <= 1'b0;
      sb_idx_q   <= {MCH_IOFF_HYP_W{1'b0}};
      sb_are_q   <= {MCH_IOFF_ACC_W{1'b0}};
      sb_aim_q   <= {MCH_IOFF_ACC_W{1'b0}};
      sc_vld_q   <= 1'b0;
      sc_last_q  <= 1'b0;
      sc_idx_q   <= {MCH_IOFF_HYP_W{1'b0}};
      sc_met_q   <= {MCH_IOFF_MET_W{1'b0}};
      best_met_q <= {MCH_IOFF_MET_W{1'b0}};
      best_idx_q <= {MCH_IOFF_HYP_W{1'b0}};
      best_any_q <= 1'b0;
      done_q     <= 1'b0;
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

      sa_vld_q  <= scan_run_q;
      sa_last_q <= scan_run_q & (scan_idx_q == MCH_IOFF_HYP_LAST);
      sa_idx_q  <= scan_idx_q;
      sa_re_q   <= scan_re;
      sa_im_q   <= scan_im;

      sb_vld_q  <= sa_vld_q;
      sb_last_q <= sa_last_q;
      sb_idx_q  <= sa_idx_q;
      sb_are_q  <= abs_re;
      sb_aim_q  <= abs_im;

      sc_vld_q  <= sb_vld_q;
      sc_last_q <= sb_last_q;
      sc_idx_q  <= sb_idx_q;
      sc_met_q  <= {1'b0, met_max} + {2'b00, met_half};

      if (scan_start) begin
        best_any_q <= 1'b0;
      end else if (take_best) begin
        best_any_q <= 1'b1;
        best_met_q <= sc_met_q;
        best_idx_q <= sc_idx_q;
      end
      done_q <= sc_vld_q & sc_last_q;
    end
  end

  // result
  wire [MCH_G_W-1:0] g_value = best_idx_q - MCH_IOFF_G_BIAS;
  wire signed [MCH_FRAC_W+4:0] frac_ext = {{5{frac_q[MCH_FRAC_W-1]}}, frac_q};
  wire signed [MCH_FRAC_W+4:0] g_ext = {g_value[MCH_G_W-1], g_value, 15'd0};
  wire signed [MCH_FRAC_W+4:0] total = frac_ext + g_ext;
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
