// Derotator: multiplies every beat read from the burst buffer by exp(-j*phase), with the phase
// computed from the beat's rel by the NCO pipeline. The burst state (residual correction, phase
// offset and epoch) changes only at a window's first beat, by the frequency step that the burst
// buffer sends with the window. The burst's own fields come with the burst buffer's job and are
// kept for two bursts, the one in the pipeline and the next. The pipeline never stalls; beats wait
// for the FFT in an output queue, and the input takes a beat only when the queue has room.
module mch_derot (
    clk,
    rst_n,
    derot_in_valid,
    derot_in_ready,
    derot_in_data,
    derot_in_rel,
    derot_in_first,
    derot_in_last,
    derot_in_tag,
    derot_in_freq,
    derot_job_valid,
    derot_job_ctx,
    derot_job_doppler,
    derot_job_ramp,
    derot_job_nlog2,
    derot_job_frac,
    derot_out_valid,
    derot_out_ready,
    derot_out_data,
    derot_out_first,
    derot_out_last,
    derot_out_tag
);

  `include "mch_all.vh"
  `include "mch_derot.vh"

  input wire clk;
  input wire rst_n;
  input wire derot_in_valid;
  output wire derot_in_ready;
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] derot_in_data;
  input wire [MCH_REL_W-1:0] derot_in_rel;
  input wire derot_in_first;
  input wire derot_in_last;
  input wire [MCH_TAG_W-1:0] derot_in_tag;
  input wire [MCH_PHASE_W-1:0] derot_in_freq;
  input wire derot_job_valid;
  // The job's context is read only by the bound checker, which matches it with the SHORT window.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCH_CTX_W-1:0] derot_job_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MCH_PHASE_W-1:0] derot_job_doppler;
  input wire [MCH_RAMP_W-1:0] derot_job_ramp;
  input wire [MCH_NLOG2_W-1:0] derot_job_nlog2;
  input wire [MCH_FRAC_W-1:0] derot_job_frac;
  output wire derot_out_valid;
  input wire derot_out_ready;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] derot_out_data;
  output wire derot_out_first;
  output wire derot_out_last;
  output wire [MCH_TAG_W-1:0] derot_out_tag;

  localparam integer DataW = MCH_CHAINS * MCH_SAMPLE_W;
  localparam integer OutW = MCH_CHAINS * MCH_CPLX_W;
  localparam integer S = MCH_DEROT_STAGES;
  localparam integer P = MCH_PHASE_W;
  localparam integer XW = MCH_ADC_W;
  localparam integer TW = MCH_DEROT_TABLE_W;
  localparam integer MW = XW + TW;
  localparam integer EntryW = MCH_TAG_W + 2 + OutW;
  localparam integer OccW = MCH_DEROT_QUEUE_AW + 1;

  // beat pipeline: valid, markers and tag travel to the end, samples to the multipliers
  reg [S-1:0] valid_q;
  reg [S-1:0] first_q;
  reg [S-1:0] last_q;
  reg [MCH_TAG_W-1:0] tag_q[0:S-1];
  reg [DataW-1:0] data_q[0:10];
  reg [MCH_REL_W-1:0] rel_s1;
  reg [MCH_REL_W-1:0] rel_s2;
  reg [OccW-1:0] occ_q;

  wire accept = derot_in_valid & derot_in_ready;
  wire pop = derot_out_valid & derot_out_ready;

  // burst state
  reg [P-1:0] freq_s1;
  reg [P-1:0] freq_s2;
  reg [P-1:0] fc_q;
  reg [MCH_EPOCH_W-1:0] epoch_q;

  wire [MCH_KIND_W-1:0] kind1 = tag_q[1][MCH_TAG_KIND_LSB+:MCH_KIND_W];
  wire new_burst = valid_q[1] & first_q[1] & (kind1 == MCH_KIND_SHORT);
  wire apply = valid_q[1] & first_q[1] & ~new_burst & (freq_s2 != {P{1'b0}});
  wire [P-1:0] fc_beat = new_burst ? {P{1'b0}} : (apply ? fc_q + freq_s2 : fc_q);
  wire [MCH_EPOCH_W-1:0] epoch_beat = new_burst ? {MCH_EPOCH_W{1'b0}}
                                    : (apply ? epoch_q + 1'b1 : epoch_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_s1 <= {P{1'b0}};
      freq_s2 <= {P{1'b0}};
      fc_q <= {P{1'b0}};
      epoch_q <= {MCH_EPOCH_W{1'b0}};
    end else begin
      freq_s1 <= derot_in_freq;
      freq_s2 <= freq_s1;
      if (new_burst || apply) begin
        fc_q <= fc_beat;
        epoch_q <= epoch_beat;
      end
    end
  end

  // burst fields: the next job's copy and the copy of the burst in stage 2
  reg next_valid_q;
  reg [P-1:0] next_fd_q;
  reg [MCH_RAMP_W-1:0] next_ramp_q;
  reg [MCH_NLOG2_W-1:0] next_nlog2_q;
  reg [MCH_FRAC_W-1:0] next_frac_q;
  reg [P-1:0] cur_fd_q;
  reg [MCH_RAMP_W-1:0] cur_ramp_q;
  reg [MCH_NLOG2_W-1:0] cur_nlog2_q;
  reg [MCH_FRAC_W-1:0] cur_frac_q;

  wire [MCH_KIND_W-1:0] kind0 = tag_q[0][MCH_TAG_KIND_LSB+:MCH_KIND_W];
  wire burst_s1 = valid_q[0] & first_q[0] & (kind0 == MCH_KIND_SHORT);
  wire in_burst = derot_in_first & (derot_in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_SHORT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_fd_q <= {P{1'b0}};
      next_ramp_q <= {MCH_RAMP_W{1'b0}};
      next_nlog2_q <= {MCH_NLOG2_W{1'b0}};
      next_frac_q <= {MCH_FRAC_W{1'b0}};
      cur_fd_q <= {P{1'b0}};
      cur_ramp_q <= {MCH_RAMP_W{1'b0}};
      cur_nlog2_q <= {MCH_NLOG2_W{1'b0}};
      cur_frac_q <= {MCH_FRAC_W{1'b0}};
    end else begin
      if (derot_job_valid) begin
        next_valid_q <= 1'b1;
        next_fd_q <= derot_job_doppler;
        next_ramp_q <= derot_job_ramp;
        next_nlog2_q <= derot_job_nlog2;
        next_frac_q <= derot_job_frac;
      end else if (burst_s1) begin
        next_valid_q <= 1'b0;
      end
      if (burst_s1) begin
        cur_fd_q <= next_fd_q;
        cur_ramp_q <= next_ramp_q;
        cur_nlog2_q <= next_nlog2_q;
        cur_frac_q <= next_frac_q;
      end
    end
  end

  // fields of the beat in stage 2
  wire [P-1:0] frac_ext = {{(P - MCH_FRAC_W) {cur_frac_q[MCH_FRAC_W-1]}}, cur_frac_q};
  wire [MCH_NLOG2_W:0] frac_shift = MCH_DEROT_FRAC_BASE[MCH_NLOG2_W:0] - {1'b0, cur_nlog2_q};
  wire [P-1:0] frac_incr = frac_ext << frac_shift;

  // |rel| as a signed 26-bit number, saturated to 25 bits
  wire [MCH_DEROT_REL_S_W-1:0] rel_s = rel_s2[MCH_DEROT_REL_S_W-1:0];
  wire [MCH_DEROT_REL_S_W-1:0] rel_neg = {MCH_DEROT_REL_S_W{1'b0}} - rel_s;
  wire [MCH_DEROT_REL_S_W-1:0] rel_abs = rel_s[MCH_DEROT_REL_S_W-1] ? rel_neg : rel_s;
  wire [MCH_DEROT_MAG_W-1:0] mag = rel_abs[MCH_DEROT_REL_S_W-1] ? {MCH_DEROT_MAG_W{1'b1}}
                                 : rel_abs[MCH_DEROT_MAG_W-1:0];

  // stage 3 registers, inputs of the NCO
  reg [P-1:0] fd_s3;
  reg [P-1:0] frac_s3;
  reg [P-1:0] fc_s3;
  reg [MCH_REL_W-1:0] rel_s3;
  reg [MCH_DEROT_MAG_W-1:0] mag_s3;
  reg [MCH_RAMP_W-1:0] ramp_s3;
  reg clear_s3;
  reg apply_s3;
  reg [P-1:0] pend_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_s3 <= {P{1'b0}};
      frac_s3 <= {P{1'b0}};
      fc_s3 <= {P{1'b0}};
      rel_s3 <= {MCH_REL_W{1'b0}};
      mag_s3 <= {MCH_DEROT_MAG_W{1'b0}};
      ramp_s3 <= {MCH_RAMP_W{1'b0}};
      clear_s3 <= 1'b0;
      apply_s3 <= 1'b0;
      pend_s3 <= {P{1'b0}};
    end else begin
      fd_s3 <= cur_fd_q;
      frac_s3 <= frac_incr;
      fc_s3 <= fc_beat;
      rel_s3 <= rel_s2;
      mag_s3 <= mag;
      ramp_s3 <= cur_ramp_q;
      clear_s3 <= new_burst;
      apply_s3 <= apply;
      pend_s3 <= freq_s2;
    end
  end

  wire [MCH_DEROT_IDX_W-1:0] nco_idx;

  mch_derot_nco u_nco (
      .clk(clk),
      .rst_n(rst_n),
      .nco_fd(fd_s3),
      .nco_frac(frac_s3),
      .nco_fc(fc_s3),
      .nco_rel(rel_s3),
      .nco_mag(mag_s3),
      .nco_ramp(ramp_s3),
      .nco_clear(clear_s3),
      .nco_apply(apply_s3),
      .nco_pend(pend_s3),
      .nco_idx(nco_idx)
  );

  // beat pipeline
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {S{1'b0}};
      first_q <= {S{1'b0}};
      last_q  <= {S{1'b0}};
      for (s = 0; s < S; s = s + 1) begin
        tag_q[s] <= {MCH_TAG_W{1'b0}};
      end
      for (s = 0; s <= 10; s = s + 1) begin
        data_q[s] <= {DataW{1'b0}};
      end
      rel_s1 <= {MCH_REL_W{1'b0}};
      rel_s2 <= {MCH_REL_W{1'b0}};
    end else begin
      valid_q  <= {valid_q[S-2:0], accept};
      first_q  <= {first_q[S-2:0], derot_in_first};
      last_q   <= {last_q[S-2:0], derot_in_last};
      tag_q[0] <= derot_in_tag;
      for (s = 1; s < S; s = s + 1) begin
        tag_q[s] <= tag_q[s-1];
      end
      tag_q[2][MCH_TAG_EPOCH_LSB+:MCH_EPOCH_W] <= epoch_beat;
      data_q[0] <= derot_in_data;
      for (s = 1; s <= 10; s = s + 1) begin
        data_q[s] <= data_q[s-1];
      end
      rel_s1 <= derot_in_rel;
      rel_s2 <= rel_s1;
    end
  end

  // stage 10: table reads
  reg [1:0] quad_s10;
  reg [TW-1:0] tk_s10;
  reg [TW-1:0] tn_s10;
  wire [TW-1:0] sin_k;
  wire [TW-1:0] sin_n;
  wire [MCH_DEROT_TABLE_AW-1:0] addr_k = {1'b0, nco_idx[MCH_DEROT_QUARTER_W-1:0]};
  wire [MCH_DEROT_TABLE_AW-1:0] addr_n = {1'b1, {MCH_DEROT_QUARTER_W{1'b0}}} - addr_k;

  mch_derot_sin u_sin_k (
      .sin_addr (addr_k),
      .sin_value(sin_k)
  );

  mch_derot_sin u_sin_n (
      .sin_addr (addr_n),
      .sin_value(sin_n)
  );

  // stage 11: cos and sin of the angle
  reg [TW-1:0] cos_s11;
  reg [TW-1:0] sin_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_s10 <= 2'd0;
      tk_s10   <= {TW{1'b0}};
      tn_s10   <= {TW{1'b0}};
      cos_s11  <= {TW{1'b0}};
      sin_s11  <= {TW{1'b0}};
    end else begin
      quad_s10 <= nco_idx[MCH_DEROT_IDX_W-1:MCH_DEROT_IDX_W-2];
      tk_s10   <= sin_k;
      tn_s10   <= sin_n;
      case (quad_s10)
        2'd0: begin
          sin_s11 <= tk_s10;
          cos_s11 <= tn_s10;
        end
        2'd1: begin
          sin_s11 <= tn_s10;
          cos_s11 <= {TW{1'b0}} - tk_s10;
        end
        2'd2: begin
          sin_s11 <= {TW{1'b0}} - tk_s10;
          cos_s11 <= {TW{1'b0}} - tn_s10;
        end
        default: begin
          sin_s11 <= {TW{1'b0}} - tn_s10;
          cos_s11 <= tk_s10;
        end
      endcase
    end
  end

  // stage 12: products, stage 13: rounded sums
  wire [DataW-1:0] data10 = data_q[10];
  wire [MW:0] round_half = {
    {(MW - MCH_DEROT_OUT_SHIFT + 1) {1'b0}}, 1'b1, {(MCH_DEROT_OUT_SHIFT - 1) {1'b0}}
  };
  reg [OutW-1:0] out_s13;

  genvar g;
  generate
    for (g = 0; g < MCH_CHAINS; g = g + 1) begin : g_chain
      reg  [MW-1:0] xc_q;
      reg  [MW-1:0] ys_q;
      reg  [MW-1:0] yc_q;
      reg  [MW-1:0] xs_q;

      wire [XW-1:0] x = data10[g*MCH_SAMPLE_W+:XW];
      wire [XW-1:0] y = data10[g*MCH_SAMPLE_W+XW+:XW];

      // The top bit and the fraction bits of the sums are dropped: the result fits in 16 bits.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  MW:0] sum_i = {xc_q[MW-1], xc_q} + {ys_q[MW-1], ys_q} + round_half;
      wire [  MW:0] sum_q = {yc_q[MW-1], yc_q} - {xs_q[MW-1], xs_q} + round_half;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          xc_q <= {MW{1'b0}};
          ys_q <= {MW{1'b0}};
          yc_q <= {MW{1'b0}};
          xs_q <= {MW{1'b0}};
          out_s13[g*MCH_CPLX_W+:MCH_CPLX_W] <= {MCH_CPLX_W{1'b0}};
        end else begin
          xc_q <= $signed(x) * $signed(cos_s11);
          ys_q <= $signed(y) * $signed(sin_s11);
          yc_q <= $signed(y) * $signed(cos_s11);
          xs_q <= $signed(x) * $signed(sin_s11);
          out_s13[g*MCH_CPLX_W+:MCH_CPLX_W] <= {
            sum_q[MCH_DEROT_OUT_SHIFT+:MCH_FFT_W], sum_i[MCH_DEROT_OUT_SHIFT+:MCH_FFT_W]
          };
        end
      end
    end
  endgenerate

  // output queue
  reg [EntryW-1:0] queue_q[0:MCH_DEROT_QUEUE_DEPTH-1];
  reg [MCH_DEROT_QUEUE_AW-1:0] wr_ptr_q;
  reg [MCH_DEROT_QUEUE_AW-1:0] rd_ptr_q;
  reg [OccW-1:0] count_q;

  wire push = valid_q[S-1];
  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < MCH_DEROT_QUEUE_DEPTH; q = q + 1) begin
        queue_q[q] <= {EntryW{1'b0}};
      end
      wr_ptr_q <= {MCH_DEROT_QUEUE_AW{1'b0}};
      rd_ptr_q <= {MCH_DEROT_QUEUE_AW{1'b0}};
      count_q <= {OccW{1'b0}};
      occ_q <= {OccW{1'b0}};
    end else begin
      if (push) begin
        queue_q[wr_ptr_q] <= {tag_q[S-1], last_q[S-1], first_q[S-1], out_s13};
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + {{(OccW - 1) {1'b0}}, push} - {{(OccW - 1) {1'b0}}, pop};
      occ_q   <= occ_q + {{(OccW - 1) {1'b0}}, accept} - {{(OccW - 1) {1'b0}}, pop};
    end
  end

  wire [EntryW-1:0] head = queue_q[rd_ptr_q];

  // A burst's first beat waits for its job's fields, and for the previous burst's first beat to
  // have taken its own copy out of the next register.
  assign derot_in_ready = (occ_q < MCH_DEROT_QUEUE_DEPTH[OccW-1:0]) &
      ~(in_burst & (~next_valid_q | burst_s1));
  assign derot_out_valid = (count_q != {OccW{1'b0}});
  assign derot_out_data = head[0+:OutW];
  assign derot_out_first = head[OutW];
  assign derot_out_last = head[OutW+1];
  assign derot_out_tag = head[OutW+2+:MCH_TAG_W];

endmodule
