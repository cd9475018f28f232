// Phase of the derotator's NCO as a pipelined function of each beat's rel: the linear term
// f*rel, the ramp term a*rel^2/2^25 and the offset C that keeps the phase continuous across
// frequency corrections. All products are split into 16-bit pieces with registered inputs.
module mch_derot_nco (
    clk,
    rst_n,
    nco_fd,
    nco_frac,
    nco_fc,
    nco_rel,
    nco_mag,
    nco_ramp,
    nco_clear,
    nco_apply,
    nco_pend,
    nco_idx
);

  `include "mch_all.vh"
  `include "mch_derot.vh"

  input wire clk;
  input wire rst_n;
  input wire [MCH_PHASE_W-1:0] nco_fd;
  input wire [MCH_PHASE_W-1:0] nco_frac;
  input wire [MCH_PHASE_W-1:0] nco_fc;
  input wire [MCH_REL_W-1:0] nco_rel;
  input wire [MCH_DEROT_MAG_W-1:0] nco_mag;
  input wire [MCH_RAMP_W-1:0] nco_ramp;
  input wire nco_clear;
  input wire nco_apply;
  input wire [MCH_PHASE_W-1:0] nco_pend;
  output wire [MCH_DEROT_IDX_W-1:0] nco_idx;

  localparam integer P = MCH_PHASE_W;
  localparam integer H = P / 2;
  localparam integer MLO = MCH_DEROT_MAG_LO_W;
  localparam integer MHI = MCH_DEROT_MAG_W - MLO;
  localparam integer SQ_W = 40;
  localparam integer RS_W = 39;

  // stage 4: frequency, rel^2 pieces, C-update pieces
  reg [P-1:0] f_s4;
  reg [P-1:0] rel_s4;
  reg [P-1:0] ramp_s4;
  reg [2*MLO-1:0] mlo_s3;
  reg [MLO+MHI-1:0] mhilo_q;
  reg [2*MHI-1:0] mhi_s3;
  reg [P-1:0] c00_q;
  reg [H-1:0] c01_q;
  reg [H-1:0] c10_q;
  reg clear_s4;
  reg apply_s4;

  wire [MLO-1:0] mag_lo = nco_mag[MLO-1:0];
  wire [MHI-1:0] mag_hi = nco_mag[MCH_DEROT_MAG_W-1:MLO];

  // The low halves of the cross products are all that reach a phase modulo 2^32.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P-1:0] c01_full = nco_pend[H-1:0] * nco_rel[P-1:H];
  wire [P-1:0] c10_full = nco_pend[P-1:H] * nco_rel[H-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_s4 <= {P{1'b0}};
      rel_s4 <= {P{1'b0}};
      ramp_s4 <= {P{1'b0}};
      mlo_s3 <= {(2 * MLO) {1'b0}};
      mhilo_q <= {(MLO + MHI) {1'b0}};
      mhi_s3 <= {(2 * MHI) {1'b0}};
      c00_q <= {P{1'b0}};
      c01_q <= {H{1'b0}};
      c10_q <= {H{1'b0}};
      clear_s4 <= 1'b0;
      apply_s4 <= 1'b0;
    end else begin
      f_s4 <= nco_fd + nco_frac + nco_fc;
      rel_s4 <= nco_rel;
      ramp_s4 <= nco_ramp;
      mlo_s3 <= mag_lo * mag_lo;
      mhilo_q <= mag_hi * mag_lo;
      mhi_s3 <= mag_hi * mag_hi;
      c00_q <= nco_pend[H-1:0] * nco_rel[H-1:0];
      c01_q <= c01_full[H-1:0];
      c10_q <= c10_full[H-1:0];
      clear_s4 <= nco_clear;
      apply_s4 <= nco_apply;
    end
  end

  // stage 5: linear pieces, partial rel^2, C update
  reg [P-1:0] l00_q;
  reg [H-1:0] l01_q;
  reg [H-1:0] l10_q;
  reg [SQ_W-MCH_DEROT_SQ_SHIFT-1:0] sq_s5;
  reg [2*MHI-1:0] mhi2_4_q;
  reg [P-1:0] ramp_s5;
  reg [P-1:0] cprod_q;
  reg clear_s5;
  reg apply_s5;

  // As for C, only the low halves of the cross products matter modulo 2^32.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P-1:0] l01_full = f_s4[H-1:0] * rel_s4[P-1:H];
  wire [P-1:0] l10_full = f_s4[P-1:H] * rel_s4[H-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // The low bits of m_lo^2 + 2*m_hi*m_lo*2^13 only feed the floor.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SQ_W-1:0] sq_sum = {{(SQ_W - 2 * MLO) {1'b0}}, mlo_s3}
                           + ({{(SQ_W - MLO - MHI) {1'b0}}, mhilo_q} << (MLO + 1));
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l00_q <= {P{1'b0}};
      l01_q <= {H{1'b0}};
      l10_q <= {H{1'b0}};
      sq_s5 <= {(SQ_W - MCH_DEROT_SQ_SHIFT) {1'b0}};
      mhi2_4_q <= {(2 * MHI) {1'b0}};
      ramp_s5 <= {P{1'b0}};
      cprod_q <= {P{1'b0}};
      clear_s5 <= 1'b0;
      apply_s5 <= 1'b0;
    end else begin
      l00_q <= f_s4[H-1:0] * rel_s4[H-1:0];
      l01_q <= l01_full[H-1:0];
      l10_q <= l10_full[H-1:0];
      sq_s5 <= sq_sum[SQ_W-1:MCH_DEROT_SQ_SHIFT];
      mhi2_4_q <= mhi_s3;
      ramp_s5 <= ramp_s4;
      cprod_q <= c00_q + {c01_q + c10_q, {H{1'b0}}};
      clear_s5 <= clear_s4;
      apply_s5 <= apply_s4;
    end
  end

  // stage 6: linear term, q = floor(m^2 / 2^18), phase offset of the window
  reg  [P-1:0] lin_s6;
  reg  [P-1:0] q_s6;
  reg  [P-1:0] ramp_s6;
  reg  [P-1:0] offset_s6;
  reg  [P-1:0] offset_q;

  wire [P-1:0] offset_next = clear_s5 ? {P{1'b0}} : (apply_s5 ? offset_q + cprod_q : offset_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lin_s6 <= {P{1'b0}};
      q_s6 <= {P{1'b0}};
      ramp_s6 <= {P{1'b0}};
      offset_s6 <= {P{1'b0}};
      offset_q <= {P{1'b0}};
    end else begin
      lin_s6 <= l00_q + {l01_q + l10_q, {H{1'b0}}};
      q_s6 <= {{(P - SQ_W + MCH_DEROT_SQ_SHIFT) {1'b0}}, sq_s5}
              + {mhi2_4_q, {(P - 2 * MHI) {1'b0}}};
      ramp_s6 <= ramp_s5;
      offset_s6 <= offset_next;
      if (clear_s5 || apply_s5) begin
        offset_q <= offset_next;
      end
    end
  end

  // stage 7: ramp pieces, a signed by q unsigned
  reg  [P-1:0] r00_q;
  // Bits of the ramp pieces above 2^39 never reach the phase.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  P:0] r01_q;
  reg  [  P:0] r10_q;
  reg  [  P:0] r11_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [P-1:0] lin_s7;
  reg  [P-1:0] offset_s7;

  wire [  H:0] a_lo = {1'b0, ramp_s6[H-1:0]};
  wire [  H:0] a_hi = {ramp_s6[P-1], ramp_s6[P-1:H]};
  wire [  H:0] q_lo = {1'b0, q_s6[H-1:0]};
  wire [  H:0] q_hi = {1'b0, q_s6[P-1:H]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r00_q <= {P{1'b0}};
      r01_q <= {(P + 1) {1'b0}};
      r10_q <= {(P + 1) {1'b0}};
      r11_q <= {(P + 1) {1'b0}};
      lin_s7 <= {P{1'b0}};
      offset_s7 <= {P{1'b0}};
    end else begin
      r00_q <= ramp_s6[H-1:0] * q_s6[H-1:0];
      r01_q <= $signed(a_lo) * $signed(q_hi);
      r10_q <= $signed(a_hi) * $signed(q_lo);
      r11_q <= $signed(a_hi) * $signed(q_hi);
      lin_s7 <= lin_s6;
      offset_s7 <= offset_s6;
    end
  end

  // stage 8: ramp term modulo 2^39
  reg [P-1:0] rs_s8;
  reg [P-1:0] lin_s8;
  reg [P-1:0] offset_s8;

  wire [RS_W-1:0] r00_ext = {{(RS_W - P) {1'b0}}, r00_q};
  wire [RS_W-1:0] r01_ext = {r01_q[RS_W-H-1:0], {H{1'b0}}};
  wire [RS_W-1:0] r10_ext = {r10_q[RS_W-H-1:0], {H{1'b0}}};
  wire [RS_W-1:0] r11_ext = {r11_q[RS_W-P-1:0], {P{1'b0}}};

  // The ramp term is floor(a*q / 2^7): the seven fraction bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RS_W-1:0] ramp_sum = r00_ext + r01_ext + r10_ext + r11_ext;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_s8 <= {P{1'b0}};
      lin_s8 <= {P{1'b0}};
      offset_s8 <= {P{1'b0}};
    end else begin
      rs_s8 <= ramp_sum[RS_W-1:RS_W-P];
      lin_s8 <= lin_s7;
      offset_s8 <= offset_s7;
    end
  end

  // stage 9: rounded phase
  reg [MCH_DEROT_IDX_W-1:0] idx_s9;

  // Only the top bits of the rounded phase address the table.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P-1:0] phase = lin_s8 - offset_s8 + rs_s8 + MCH_DEROT_PHASE_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_s9 <= {MCH_DEROT_IDX_W{1'b0}};
    end else begin
      idx_s9 <= phase[P-1:P-MCH_DEROT_IDX_W];
    end
  end

  assign nco_idx = idx_s9;

endmodule
