// MMSE equalizer across the enabled chains and max-log LLR demapper of the full build.
// Each data bin is weighted per chain by the reciprocal of its noise variance, combined,
// divided by the combined gain plus one through a second reciprocal, and turned into up to
// eight saturated 6-bit LLRs scaled by the post-combining SINR. The pipeline never stalls:
// an output queue behind it holds every item in flight, and new bins enter only on credit.
module mch_eqdm (
    clk,
    rst_n,
    eq_in_valid,
    eq_in_ready,
    eq_in_y,
    eq_in_h,
    eq_in_nv,
    eq_in_class,
    eq_in_bin,
    eq_in_first,
    eq_in_last,
    eq_in_tag,
    eq_in_mask,
    eq_in_mod,
    eq_in_scale,
    m_llr_tdata,
    m_llr_tvalid,
    m_llr_tready,
    m_llr_tlast,
    m_llr_tuser,
    eq_done_valid,
    eq_done_ctx,
    eq_done_nsym
);

  `include "mch_all.vh"
  `include "mch_eqdm.vh"

  input wire clk;
  input wire rst_n;
  input wire eq_in_valid;
  output wire eq_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] eq_in_y;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] eq_in_h;
  input wire [MCH_CHAINS*MCH_NV_W-1:0] eq_in_nv;
  input wire [MCH_CLASS_W-1:0] eq_in_class;
  /* verilator lint_off UNUSEDSIGNAL */
  // the bin order is implied by the stream, so the index is not needed
  input wire [MCH_BIN_W-1:0] eq_in_bin;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire eq_in_first;
  input wire eq_in_last;
  input wire [MCH_TAG_W-1:0] eq_in_tag;
  input wire [MCH_CHAINS-1:0] eq_in_mask;
  input wire [1:0] eq_in_mod;
  input wire [MCH_EQ_SCALE_W-1:0] eq_in_scale;
  output wire [MCH_LLR_NUM*MCH_LLR_W-1:0] m_llr_tdata;
  output wire m_llr_tvalid;
  input wire m_llr_tready;
  output wire m_llr_tlast;
  output wire [MCH_OUT_USER_W-1:0] m_llr_tuser;
  output wire eq_done_valid;
  output wire [MCH_CTX_W-1:0] eq_done_ctx;
  output wire [MCH_SYM_W-1:0] eq_done_nsym;

  localparam integer PAYLOAD_W = 2 * MCH_CHAINS * MCH_CPLX_W + MCH_CHAINS * MCH_NV_W;
  localparam integer SIDE_W = MCH_CHAINS + 2 + MCH_EQ_SCALE_W;
  localparam integer META_W = 1 + MCH_EQ_ITEM_W + MCH_EQ_USER_W + 2 + MCH_CTX_W + MCH_SYM_W;
  localparam integer RANGE_W = 40;
  localparam integer LLR_P_W = 34;

  // pipeline depths between named stages
  localparam integer DEPTH_TOTAL = 27;
  localparam integer DEPTH_PRE = 5;
  localparam integer DEPTH_GAIN_WAIT = 7;

  wire credit;

  // framer outputs (stage 0)
  wire item_valid;
  wire [MCH_EQ_ITEM_W-1:0] item_kind;
  wire [PAYLOAD_W-1:0] item_payload;
  wire [SIDE_W-1:0] item_side;
  wire [MCH_EQ_USER_W-1:0] item_user;
  wire item_last;
  wire item_done;
  wire [MCH_CTX_W-1:0] item_ctx;
  wire [MCH_SYM_W-1:0] item_nsym;
  wire [SIDE_W-1:0] in_side;

  wire [MCH_CHAINS*MCH_CPLX_W-1:0] s0_y;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] s0_h;
  wire [MCH_CHAINS*MCH_NV_W-1:0] s0_nv;
  wire [MCH_CHAINS-1:0] s0_mask;
  wire [1:0] s0_mod;
  wire [MCH_EQ_SCALE_W-1:0] s0_scale;

  // output register


  assign in_side = {eq_in_scale, eq_in_mod, eq_in_mask};

  mch_eqdm_frame #(
      .PAYLOAD_W(PAYLOAD_W),
      .SIDE_W(SIDE_W),
      .HEADER(0)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .frm_advance(credit),
      .frm_in_valid(eq_in_valid),
      .frm_in_ready(eq_in_ready),
      .frm_in_class(eq_in_class),
      .frm_in_first(eq_in_first),
      .frm_in_last(eq_in_last),
      .frm_in_tag(eq_in_tag),
      .frm_in_payload({eq_in_nv, eq_in_h, eq_in_y}),
      .frm_in_side(in_side),
      .frm_out_valid(item_valid),
      .frm_out_kind(item_kind),
      .frm_out_payload(item_payload),
      .frm_out_side(item_side),
      .frm_out_user(item_user),
      .frm_out_last(item_last),
      .frm_out_done(item_done),
      .frm_out_ctx(item_ctx),
      .frm_out_nsym(item_nsym)
  );

  assign s0_y = item_payload[0+:MCH_CHAINS*MCH_CPLX_W];
  assign s0_h = item_payload[MCH_CHAINS*MCH_CPLX_W+:MCH_CHAINS*MCH_CPLX_W];
  assign s0_nv = item_payload[2*MCH_CHAINS*MCH_CPLX_W+:MCH_CHAINS*MCH_NV_W];
  assign s0_mask = item_side[0+:MCH_CHAINS];
  assign s0_mod = item_side[MCH_CHAINS+:2];
  assign s0_scale = item_side[MCH_CHAINS+2+:MCH_EQ_SCALE_W];

  // item control travels beside the datapath
  wire [META_W-1:0] meta_in;
  wire [META_W-1:0] meta_out;

  assign meta_in = {item_valid, item_kind, item_user, item_last, item_done, item_ctx, item_nsym};

  mch_eqdm_delay #(
      .WIDTH(META_W),
      .DEPTH(DEPTH_TOTAL),
      .RESET(1)
  ) u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .dly_in(meta_in),
      .dly_out(meta_out)
  );

  // burst fields needed late in the pipeline
  wire [1:0] s12_mod;
  wire [MCH_EQ_SCALE_W-1:0] s12_scale;
  wire [1:0] s19_mod;
  reg [1:0] s20_mod;
  reg [MCH_EQ_CK_W-1:0] s20_level;

  mch_eqdm_delay #(
      .WIDTH(2 + MCH_EQ_SCALE_W),
      .DEPTH(12),
      .RESET(0)
  ) u_burst_dly (
      .clk(clk),
      .rst_n(rst_n),
      .dly_in({s0_mod, s0_scale}),
      .dly_out({s12_mod, s12_scale})
  );

  mch_eqdm_delay #(
      .WIDTH(2),
      .DEPTH(7),
      .RESET(0)
  ) u_mod_dly (
      .clk(clk),
      .rst_n(rst_n),
      .dly_in(s12_mod),
      .dly_out(s19_mod)
  );

  // level grid scale round(2^12 sqrt(Kmod)), registered for the axis multipliers
  always @(posedge clk) begin
    s20_mod <= s19_mod;
    case (s19_mod)
      MCH_MOD_QPSK: s20_level <= 17'd5793;
      MCH_MOD_QAM16: s20_level <= 17'd12953;
      MCH_MOD_QAM64: s20_level <= 17'd26545;
      default: s20_level <= 17'd53405;
    endcase
  end

  // per-chain weighting and products
  wire [MCH_CHAINS*MCH_EQ_LZ_W-1:0] s1_lz;
  wire [MCH_CHAINS*MCH_EQ_RCP_OUT_W-1:0] s5_weight;
  wire [MCH_CHAINS*MCH_EQ_LZ_W-1:0] s5_lz;
  wire [MCH_CHAINS-1:0] s5_mask;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] s5_y;
  wire [MCH_CHAINS*MCH_CPLX_W-1:0] s5_h;
  reg [MCH_EQ_LZ_W-1:0] s6_lmax;
  wire [MCH_EQ_LZ_W-1:0] lmax_s5;
  reg [MCH_CHAINS*MCH_EQ_SUM_W-1:0] s10_nr;
  reg [MCH_CHAINS*MCH_EQ_SUM_W-1:0] s10_ni;
  reg [MCH_CHAINS*MCH_EQ_SUM_W-1:0] s10_g;

  mch_eqdm_delay #(
      .WIDTH(MCH_CHAINS + 2 * MCH_CHAINS * MCH_CPLX_W),
      .DEPTH(DEPTH_PRE),
      .RESET(0)
  ) u_pre_dly (
      .clk(clk),
      .rst_n(rst_n),
      .dly_in({s0_mask, s0_y, s0_h}),
      .dly_out({s5_mask, s5_y, s5_h})
  );

  mch_eqdm_delay #(
      .WIDTH(MCH_CHAINS * MCH_EQ_LZ_W),
      .DEPTH(MCH_EQ_RCP_LAT),
      .RESET(0)
  ) u_lz_dly (
      .clk(clk),
      .rst_n(rst_n),
      .dly_in(s1_lz),
      .dly_out(s5_lz)
  );

  // largest leading-zero count over the enabled chains
  function [MCH_EQ_LZ_W-1:0] lz_max;
    input [MCH_CHAINS*MCH_EQ_LZ_W-1:0] counts;
    input [MCH_CHAINS-1:0] mask;
    integer k;
    begin
      lz_max = {MCH_EQ_LZ_W{1'b0}};
      for (k = 0; k < MCH_CHAINS; k = k + 1) begin
        if (mask[k] && (counts[k*MCH_EQ_LZ_W+:MCH_EQ_LZ_W] > lz_max)) begin
          lz_max = counts[k*MCH_EQ_LZ_W+:MCH_EQ_LZ_W];
        end
      end
    end
  endfunction

  assign lmax_s5 = lz_max(s5_lz, s5_mask);

  always @(posedge clk) begin
    s6_lmax <= lmax_s5;
  end

  genvar c;
  generate
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin : g_chain
      wire [MCH_NV_W-1:0] nv_word;
      wire [MCH_NV_W-1:0] nv_floor;
      reg [MCH_EQ_LZ_W-1:0] lz_s1;
      reg [MCH_EQ_RCP_IN_W-1:0] norm_s1;
      reg [MCH_EQ_LZ_W-1:0] lz_s0;
      wire [MCH_EQ_RCP_OUT_W-1:0] weight_s5;

      // noise variance normalisation
      assign nv_word  = s0_nv[c*MCH_NV_W+:MCH_NV_W];
      assign nv_floor = (nv_word == {MCH_NV_W{1'b0}}) ? {{(MCH_NV_W - 1) {1'b0}}, 1'b1} : nv_word;

      integer b;
      always @(*) begin
        lz_s0 = {MCH_EQ_LZ_W{1'b0}};
        for (b = 0; b < MCH_NV_W; b = b + 1) begin
          if (nv_floor[b]) begin
            lz_s0 = MCH_NV_W[MCH_EQ_LZ_W-1:0] - 1'b1 - b[MCH_EQ_LZ_W-1:0];
          end
        end
      end

      always @(posedge clk) begin
        lz_s1   <= lz_s0;
        norm_s1 <= nv_floor << lz_s0;
      end

      assign s1_lz[c*MCH_EQ_LZ_W+:MCH_EQ_LZ_W] = lz_s1;

      mch_eqdm_recip u_recip (
          .clk(clk),
          .rcp_in(norm_s1),
          .rcp_out(weight_s5)
      );

      assign s5_weight[c*MCH_EQ_RCP_OUT_W+:MCH_EQ_RCP_OUT_W] = weight_s5;

      // weighted channel estimate
      reg [4:0] shift_s6;
      reg en_s6;
      reg signed [MCH_FFT_W-1:0] hi_s6;
      reg signed [MCH_FFT_W-1:0] hq_s6;
      reg signed [MCH_FFT_W-1:0] yi_s6;
      reg signed [MCH_FFT_W-1:0] yq_s6;
      reg signed [MCH_EQ_RCP_OUT_W:0] w_s6;
      reg signed [MCH_EQ_PROD_W-1:0] hwi_s7;
      reg signed [MCH_EQ_PROD_W-1:0] hwq_s7;
      reg [4:0] shift_s7;
      reg en_s7;
      reg signed [MCH_FFT_W-1:0] hi_s7;
      reg signed [MCH_FFT_W-1:0] hq_s7;
      reg signed [MCH_FFT_W-1:0] yi_s7;
      reg signed [MCH_FFT_W-1:0] yq_s7;
      reg signed [MCH_EQ_HW_W-1:0] hwi_s8;
      reg signed [MCH_EQ_HW_W-1:0] hwq_s8;
      reg signed [MCH_FFT_W-1:0] hi_s8;
      reg signed [MCH_FFT_W-1:0] hq_s8;
      reg signed [MCH_FFT_W-1:0] yi_s8;
      reg signed [MCH_FFT_W-1:0] yq_s8;
      reg signed [MCH_EQ_PROD_W-1:0] p_ri_s9;
      reg signed [MCH_EQ_PROD_W-1:0] p_rq_s9;
      reg signed [MCH_EQ_PROD_W-1:0] p_iq_s9;
      reg signed [MCH_EQ_PROD_W-1:0] p_ii_s9;
      reg signed [MCH_EQ_PROD_W-1:0] p_gi_s9;
      reg signed [MCH_EQ_PROD_W-1:0] p_gq_s9;
      // only the low bits survive the shift, which is at least 16
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [MCH_EQ_PROD_W-1:0] hwi_full;
      wire signed [MCH_EQ_PROD_W-1:0] hwq_full;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        shift_s6 <= 5'd16 + {1'b0, lmax_s5} - {1'b0, s5_lz[c*MCH_EQ_LZ_W+:MCH_EQ_LZ_W]};
        en_s6 <= s5_mask[c];
        hi_s6 <= s5_h[c*MCH_CPLX_W+:MCH_FFT_W];
        hq_s6 <= s5_h[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W];
        yi_s6 <= s5_y[c*MCH_CPLX_W+:MCH_FFT_W];
        yq_s6 <= s5_y[c*MCH_CPLX_W+MCH_FFT_W+:MCH_FFT_W];
        w_s6 <= {1'b0, s5_weight[c*MCH_EQ_RCP_OUT_W+:MCH_EQ_RCP_OUT_W]};

        hwi_s7 <= hi_s6 * w_s6;
        hwq_s7 <= hq_s6 * w_s6;
        shift_s7 <= shift_s6;
        en_s7 <= en_s6;
        hi_s7 <= hi_s6;
        hq_s7 <= hq_s6;
        yi_s7 <= yi_s6;
        yq_s7 <= yq_s6;

        hwi_s8 <= en_s7 ? hwi_full[MCH_EQ_HW_W-1:0] : {MCH_EQ_HW_W{1'b0}};
        hwq_s8 <= en_s7 ? hwq_full[MCH_EQ_HW_W-1:0] : {MCH_EQ_HW_W{1'b0}};
        hi_s8 <= hi_s7;
        hq_s8 <= hq_s7;
        yi_s8 <= yi_s7;
        yq_s8 <= yq_s7;

        p_ri_s9 <= hwi_s8 * yi_s8;
        p_rq_s9 <= hwq_s8 * yq_s8;
        p_iq_s9 <= hwi_s8 * yq_s8;
        p_ii_s9 <= hwq_s8 * yi_s8;
        p_gi_s9 <= hwi_s8 * hi_s8;
        p_gq_s9 <= hwq_s8 * hq_s8;

        s10_nr[c*MCH_EQ_SUM_W+:MCH_EQ_SUM_W] <= {{3{p_ri_s9[MCH_EQ_PROD_W-1]}}, p_ri_s9} +
              {{3{p_rq_s9[MCH_EQ_PROD_W-1]}}, p_rq_s9};
        s10_ni[c*MCH_EQ_SUM_W+:MCH_EQ_SUM_W] <= {{3{p_iq_s9[MCH_EQ_PROD_W-1]}}, p_iq_s9} -
              {{3{p_ii_s9[MCH_EQ_PROD_W-1]}}, p_ii_s9};
        s10_g[c*MCH_EQ_SUM_W+:MCH_EQ_SUM_W] <= {{3{p_gi_s9[MCH_EQ_PROD_W-1]}}, p_gi_s9} +
              {{3{p_gq_s9[MCH_EQ_PROD_W-1]}}, p_gq_s9};
      end

      assign hwi_full = hwi_s7 >>> shift_s7;
      assign hwq_full = hwq_s7 >>> shift_s7;
    end
  endgenerate

  // sums across chains
  reg signed [MCH_EQ_SUM_W-1:0] nr_pair_s11[0:1];
  reg signed [MCH_EQ_SUM_W-1:0] ni_pair_s11[0:1];
  reg signed [MCH_EQ_SUM_W-1:0] g_pair_s11[0:1];
  reg signed [MCH_EQ_SUM_W-1:0] nr_s12;
  reg signed [MCH_EQ_SUM_W-1:0] ni_s12;
  reg signed [MCH_EQ_SUM_W-1:0] g_s12;
  reg signed [MCH_EQ_SUM_W-1:0] nr_s13;
  reg signed [MCH_EQ_SUM_W-1:0] ni_s13;
  reg signed [MCH_EQ_SUM_W-1:0] dt_s13;
  wire [MCH_EQ_LZ_W-1:0] s12_lmax;
  wire [MCH_EQ_SUM_W-1:0] one_s12;
  integer p;

  mch_eqdm_delay #(
      .WIDTH(MCH_EQ_LZ_W),
      .DEPTH(6),
      .RESET(0)
  ) u_lmax_dly (
      .clk(clk),
      .rst_n(rst_n),
      .dly_in(s6_lmax),
      .dly_out(s12_lmax)
  );

  assign one_s12 = {{(MCH_EQ_SUM_W - 1) {1'b0}}, 1'b1} << (6'd23 - {2'b00, s12_lmax});

  always @(posedge clk) begin
    for (p = 0; p < 2; p = p + 1) begin
      nr_pair_s11[p] <= s10_nr[2*p*MCH_EQ_SUM_W+:MCH_EQ_SUM_W] +
            s10_nr[(2*p+1)*MCH_EQ_SUM_W+:MCH_EQ_SUM_W];
      ni_pair_s11[p] <= s10_ni[2*p*MCH_EQ_SUM_W+:MCH_EQ_SUM_W] +
            s10_ni[(2*p+1)*MCH_EQ_SUM_W+:MCH_EQ_SUM_W];
      g_pair_s11[p] <= s10_g[2*p*MCH_EQ_SUM_W+:MCH_EQ_SUM_W] +
            s10_g[(2*p+1)*MCH_EQ_SUM_W+:MCH_EQ_SUM_W];
    end
    nr_s12 <= nr_pair_s11[0] + nr_pair_s11[1];
    ni_s12 <= ni_pair_s11[0] + ni_pair_s11[1];
    g_s12  <= g_pair_s11[0] + g_pair_s11[1];
    nr_s13 <= nr_s12;
    ni_s13 <= ni_s12;
    dt_s13 <= g_s12 + one_s12;
  end

  // bit length of a non-negative word
  function [MCH_EQ_Q_W-1:0] bit_length;
    input [RANGE_W-1:0] value;
    integer i;
    begin
      bit_length = {MCH_EQ_Q_W{1'b0}};
      for (i = 0; i < RANGE_W; i = i + 1) begin
        if (value[i]) begin
          bit_length = i[MCH_EQ_Q_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // normalisation of the combined gain
  reg [MCH_EQ_Q_W-1:0] q_s14;
  reg signed [MCH_EQ_SUM_W-1:0] nr_s14;
  reg signed [MCH_EQ_SUM_W-1:0] ni_s14;
  reg [MCH_EQ_SUM_W-1:0] dt_s14;
  reg [MCH_EQ_RCP_IN_W-1:0] d2_s15;
  reg signed [MCH_EQ_NORM_W-1:0] n2r_s15;
  reg signed [MCH_EQ_NORM_W-1:0] n2i_s15;
  wire signed [MCH_EQ_SUM_W+7:0] nr_wide;
  wire signed [MCH_EQ_SUM_W+7:0] ni_wide;
  wire [MCH_EQ_SUM_W+7:0] dt_wide;
  wire signed [MCH_EQ_SUM_W+7:0] nr_scaled;
  wire signed [MCH_EQ_SUM_W+7:0] ni_scaled;
  // the normalised gain keeps its top 16 bits only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_EQ_SUM_W+7:0] dt_scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  wire left_shift;
  wire [MCH_EQ_Q_W-1:0] right_amount;
  wire [MCH_EQ_Q_W-1:0] left_amount;

  always @(posedge clk) begin
    q_s14  <= bit_length({{(RANGE_W - MCH_EQ_SUM_W) {1'b0}}, dt_s13}) - 1'b1;
    nr_s14 <= nr_s13;
    ni_s14 <= ni_s13;
    dt_s14 <= dt_s13;
  end

  assign left_shift = (q_s14 < 6'd15);
  assign right_amount = q_s14 - 6'd15;
  assign left_amount = 6'd15 - q_s14;
  assign nr_wide = {{8{nr_s14[MCH_EQ_SUM_W-1]}}, nr_s14};
  assign ni_wide = {{8{ni_s14[MCH_EQ_SUM_W-1]}}, ni_s14};
  assign dt_wide = {8'd0, dt_s14};
  assign nr_scaled = left_shift ? (nr_wide <<< left_amount) : (nr_wide >>> right_amount);
  assign ni_scaled = left_shift ? (ni_wide <<< left_amount) : (ni_wide >>> right_amount);
  assign dt_scaled = left_shift ? (dt_wide << left_amount) : (dt_wide >> right_amount);

  // clamp to the signed 18-bit range
  function signed [MCH_EQ_NORM_W-1:0] clamp_norm;
    input signed [MCH_EQ_SUM_W+7:0] value;
    begin
      if (value > $signed(
              {{(MCH_EQ_SUM_W + 8 - MCH_EQ_NORM_W + 1) {1'b0}}, {(MCH_EQ_NORM_W - 1) {1'b1}}}
          )) begin
        clamp_norm = {1'b0, {(MCH_EQ_NORM_W - 1) {1'b1}}};
      end else if (value < $signed(
              {{(MCH_EQ_SUM_W + 8 - MCH_EQ_NORM_W + 1) {1'b1}}, {(MCH_EQ_NORM_W - 1) {1'b0}}}
          )) begin
        clamp_norm = {1'b1, {(MCH_EQ_NORM_W - 1) {1'b0}}};
      end else begin
        clamp_norm = value[MCH_EQ_NORM_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    d2_s15  <= dt_scaled[MCH_EQ_RCP_IN_W-1:0];
    n2r_s15 <= clamp_norm(nr_scaled);
    n2i_s15 <= clamp_norm(ni_scaled);
  end

  // division by the combined gain plus one
  wire [MCH_EQ_RCP_OUT_W-1:0] y2_s19;
  wire signed [MCH_EQ_NORM_W-1:0] n2r_s19;
  wire signed [MCH_EQ_NORM_W-1:0] n2i_s19;
  reg signed [MCH_EQ_X_W-1:0] xr_s20;
  reg signed [MCH_EQ_X_W-1:0] xi_s20;
  // x is the product over 2^18, and its range fits 16 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MCH_EQ_NORM_W+MCH_EQ_RCP_OUT_W:0] xr_full;
  wire signed [MCH_EQ_NORM_W+MCH_EQ_RCP_OUT_W:0] xi_full;
  /* verilator lint_on UNUSEDSIGNAL */

  mch_eqdm_recip u_recip_gain (
      .clk(clk),
      .rcp_in(d2_s15),
      .rcp_out(y2_s19)
  );

  mch_eqdm_delay #(
      .WIDTH(2 * MCH_EQ_NORM_W),
      .DEPTH(MCH_EQ_RCP_LAT),
      .RESET(0)
  ) u_norm_dly (
      .clk(clk),
      .rst_n(rst_n),
      .dly_in({n2r_s15, n2i_s15}),
      .dly_out({n2r_s19, n2i_s19})
  );

  assign xr_full = n2r_s19 * $signed({1'b0, y2_s19});
  assign xi_full = n2i_s19 * $signed({1'b0, y2_s19});

  always @(posedge clk) begin
    xr_s20 <= xr_full[18+:MCH_EQ_X_W];
    xi_s20 <= xi_full[18+:MCH_EQ_X_W];
  end

  // soft bits per axis
  wire [2*4*MCH_EQ_U_W-1:0] metric_s24;

  mch_eqdm_axis u_axis_i (
      .clk(clk),
      .axis_mod(s20_mod),
      .axis_level(s20_level),
      .axis_x(xr_s20),
      .axis_metric(metric_s24[0+:4*MCH_EQ_U_W])
  );

  mch_eqdm_axis u_axis_q (
      .clk(clk),
      .axis_mod(s20_mod),
      .axis_level(s20_level),
      .axis_x(xi_s20),
      .axis_metric(metric_s24[4*MCH_EQ_U_W+:4*MCH_EQ_U_W])
  );

  // gain from the post-combining SINR, the register scale and the constellation
  wire [MCH_EQ_GAIN_W-1:0] gain_s17;
  wire signed [MCH_EQ_EXP_W-1:0] shift_s17;
  wire [MCH_EQ_GAIN_W-1:0] gain_s23;
  wire signed [MCH_EQ_EXP_W-1:0] shift_s23;
  reg signed [MCH_EQ_EXP_W-1:0] shift_s24;
  wire [1:0] mod_s24;

  mch_eqdm_gain u_gain (
      .clk(clk),
      .gain_sinr(g_s12[MCH_EQ_SUM_W-2:0]),
      .gain_lmax(s12_lmax),
      .gain_scale(s12_scale),
      .gain_mod(s12_mod),
      .gain_mant(gain_s17),
      .gain_shift(shift_s17)
  );

  mch_eqdm_delay #(
      .WIDTH(MCH_EQ_GAIN_W + MCH_EQ_EXP_W),
      .DEPTH(DEPTH_GAIN_WAIT - 1),
      .RESET(0)
  ) u_gain_dly (
      .clk(clk),
      .rst_n(rst_n),
      .dly_in({gain_s17, shift_s17}),
      .dly_out({gain_s23, shift_s23})
  );

  always @(posedge clk) begin
    shift_s24 <= shift_s23;
  end

  mch_eqdm_delay #(
      .WIDTH(2),
      .DEPTH(4),
      .RESET(0)
  ) u_mod_out_dly (
      .clk(clk),
      .rst_n(rst_n),
      .dly_in(s20_mod),
      .dly_out(mod_s24)
  );

  // LLR scaling, rounding and saturation
  wire [MCH_LLR_NUM*MCH_LLR_W-1:0] llr_s27;
  reg [2*4*LLR_P_W-1:0] prod_s25;

  // Every axis metric is scaled before the pick, so the multipliers see registers only. Each
  // multiplier has its own copy of the gain, and synthesis must keep the copies apart.
  genvar m;
  generate
    for (m = 0; m < 2 * 4; m = m + 1) begin : g_scale
      wire signed [MCH_EQ_U_W-1:0] metric;
      (* keep = "true" *) reg [MCH_EQ_GAIN_W-1:0] gain_s24;

      assign metric = metric_s24[m*MCH_EQ_U_W+:MCH_EQ_U_W];

      always @(posedge clk) begin
        gain_s24 <= gain_s23;
        prod_s25[m*LLR_P_W+:LLR_P_W] <= metric * $signed({1'b0, gain_s24});
      end
    end
  endgenerate

  genvar l;
  generate
    for (l = 0; l < MCH_LLR_NUM; l = l + 1) begin : g_llr
      // LLR l is bit l of the axis pair: I bits first, then Q bits
      wire signed [LLR_P_W-1:0] prod_s25_l;
      wire used;
      // Each lane registers its own copy of the modulation and the shift, so that no register
      // drives the picks and roundings of all eight lanes. Synthesis must keep the copies apart.
      (* keep = "true" *) reg [1:0] mod_s25;
      (* keep = "true" *) reg signed [MCH_EQ_EXP_W-1:0] shift_s25;
      reg signed [RANGE_W+8:0] round_s26;
      reg [MCH_EQ_EXP_W-1:0] amount_s26;
      reg left_s26;
      reg used_s26;
      reg [MCH_LLR_W-1:0] llr_s27_q;
      wire signed [RANGE_W+8:0] prod_wide;
      wire signed [RANGE_W+8:0] shifted;
      wire [MCH_EQ_EXP_W-1:0] right_shift;
      wire [MCH_EQ_EXP_W-1:0] left_amount_l;

      mch_eqdm_pick #(
          .WIDTH(LLR_P_W)
      ) u_pick (
          .pick_mod(mod_s25),
          .pick_index(l[2:0]),
          .pick_metrics(prod_s25),
          .pick_metric(prod_s25_l),
          .pick_used(used)
      );

      assign prod_wide = {{(RANGE_W + 9 - LLR_P_W) {prod_s25_l[LLR_P_W-1]}}, prod_s25_l};
      assign right_shift = (shift_s25 > 7'sd34) ? 7'd34 : shift_s25;
      assign left_amount_l = (shift_s25 < -7'sd8) ? 7'd8 : -shift_s25;

      always @(posedge clk) begin
        mod_s25   <= mod_s24;
        shift_s25 <= shift_s24;

        if (shift_s25 > 7'sd0) begin
          round_s26  <= prod_wide + ({{(RANGE_W + 8) {1'b0}}, 1'b1} << (right_shift - 1'b1));
          amount_s26 <= right_shift;
          left_s26   <= 1'b0;
        end else begin
          round_s26  <= prod_wide;
          amount_s26 <= left_amount_l;
          left_s26   <= 1'b1;
        end
        used_s26  <= used;

        llr_s27_q <= used_s26 ? llr_clamp(shifted) : {MCH_LLR_W{1'b0}};
      end

      assign shifted = left_s26 ? (round_s26 <<< amount_s26) : (round_s26 >>> amount_s26);
      assign llr_s27[l*MCH_LLR_W+:MCH_LLR_W] = llr_s27_q;
    end
  endgenerate

  localparam signed [RANGE_W+8:0] LLR_HIGH = {
    {(RANGE_W + 9 - MCH_LLR_W) {1'b0}}, MCH_EQ_LLR_MAX[MCH_LLR_W-1:0]
  };
  localparam signed [RANGE_W+8:0] LLR_LOW = -LLR_HIGH;

  function [MCH_LLR_W-1:0] llr_clamp;
    input signed [RANGE_W+8:0] value;
    begin
      if (value > LLR_HIGH) begin
        llr_clamp = LLR_HIGH[MCH_LLR_W-1:0];
      end else if (value < LLR_LOW) begin
        llr_clamp = LLR_LOW[MCH_LLR_W-1:0];
      end else begin
        llr_clamp = value[MCH_LLR_W-1:0];
      end
    end
  endfunction

  // output queue
  wire meta_valid;
  wire [MCH_EQ_ITEM_W-1:0] meta_kind;
  wire [MCH_EQ_USER_W-1:0] meta_user;
  wire meta_last;
  wire meta_done;
  wire [MCH_CTX_W-1:0] meta_ctx;
  wire [MCH_SYM_W-1:0] meta_nsym;

  assign {meta_valid, meta_kind, meta_user, meta_last, meta_done, meta_ctx, meta_nsym} = meta_out;

  mch_eqdm_outq #(
      .DATA_W(MCH_LLR_NUM * MCH_LLR_W),
      .DEPTH(MCH_EQ_OUTQ_DEPTH),
      .AW(MCH_EQ_OUTQ_AW)
  ) u_outq (
      .clk(clk),
      .rst_n(rst_n),
      .oq_enter(item_valid),
      .oq_credit(credit),
      .oq_push(meta_valid),
      .oq_kind(meta_kind),
      .oq_data((meta_kind == MCH_EQ_ITEM_DATA) ? llr_s27 : {MCH_LLR_NUM * MCH_LLR_W{1'b0}}),
      .oq_user(meta_user),
      .oq_last(meta_last),
      .oq_done(meta_done),
      .oq_ctx(meta_ctx),
      .oq_nsym(meta_nsym),
      .m_tdata(m_llr_tdata),
      .m_tvalid(m_llr_tvalid),
      .m_tready(m_llr_tready),
      .m_tlast(m_llr_tlast),
      .m_tuser(m_llr_tuser),
      .done_valid(eq_done_valid),
      .done_ctx(eq_done_ctx),
      .done_nsym(eq_done_nsym)
  );

endmodule
