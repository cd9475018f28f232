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

  // stage 3: frequency, rel^2 pieces, C-update pieces
  reg [P-1:0] f3_q;
  reg [P-1:0] rel3_q;
  reg [P-1:0] ramp3_q;
  reg [2*MLO-1:0] mlo2_q;
  reg [MLO+MHI-1:0] mhilo_q;
  reg [2*MHI-1:0] mhi2_q;
  reg [P-1:0] c00_q;
  reg [H-1:0] c01_q;
  reg [H-1:0] c10_q;
  reg clear3_q;
  reg apply3_q;

  wire [MLO-1:0] mag_lo = nco_mag[MLO-1:0];
  wire [MHI-1:0] mag_hi = nco_mag[MCH_DEROT_MAG_W-1:MLO];

  // The low halves of the cross products are all that reach a phase modulo 2^32.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P-1:0] c01_full = nco_pend[H-1:0] * nco_rel[P-1:H];
  wire [P-1:0] c10_full = nco_pend[P-1:H] * nco_rel[H-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f3_q <= {P{1'b0}};
      rel3_q <= {P{1'b0}};
      ramp3_q <= {P{1'b0}};
      mlo2_q <= {(2 * MLO) {1'b0}};
      mhilo_q <= {(MLO + MHI) {1'b0}};
      mhi2_q <= {(2 * MHI) {1'b0}};
      c00_q <= {P{1'b0}};
      c01_q <= {H{1'b0}};
      c10_q <= {H{1'b0}};
      clear3_q <= 1'b0;
      apply3_q <= 1'b0;
    end else begin
      f3_q <= nco_fd + nco_frac + nco_fc;
      rel3_q <= nco_rel;
      ramp3_q <= nco_ramp;
      mlo2_q <= mag_lo * mag_lo;
      mhilo_q <= mag_hi * mag_lo;
      mhi2_q <= mag_hi * mag_hi;
      c00_q <= nco_pend[H-1:0] * nco_rel[H-1:0];
      c01_q <= c01_full[H-1:0];
      c10_q <= c10_full[H-1:0];
      clear3_q <= nco_clear;
      apply3_q <= nco_apply;
    end
  end

  // stage 4: linear pieces, partial rel^2, C update
  reg [P-1:0] l00_q;
  reg [H-1:0] l01_q;
  reg [H-1:0] l10_q;
  reg [SQ_W-MCH_DEROT_SQ_SHIFT-1:0] sq4_q;
  reg [2*MHI-1:0] mhi2_4_q;
  reg [P-1:0] ramp4_q;
  reg [P-1:0] cprod_q;
  reg clear4_q;
  reg apply4_q;

  // As for C, only the low halves of the cross products matter modulo 2^32.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P-1:0] l01_full = f3_q[H-1:0] * rel3_q[P-1:H];
  wire [P-1:0] l10_full = f3_q[P-1:H] * rel3_q[H-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // The low bits of m_lo^2 + 2*m_hi*m_lo*2^13 only feed the floor.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SQ_W-1:0] sq_sum = {{(SQ_W - 2 * MLO) {1'b0}}, mlo2_q}
                           + ({{(SQ_W - MLO - MHI) {1'b0}}, mhilo_q} << (MLO + 1));
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l00_q <= {P{1'b0}};
      l01_q <= {H{1'b0}};
      l10_q <= {H{1'b0}};
      sq4_q <= {(SQ_W - MCH_DEROT_SQ_SHIFT) {1'b0}};
      mhi2_4_q <= {(2 * MHI) {1'b0}};
      ramp4_q <= {P{1'b0}};
      cprod_q <= {P{1'b0}};
      clear4_q <= 1'b0;
      apply4_q <= 1'b0;
    end else begin
      l00_q <= f3_q[H-1:0] * rel3_q[H-1:0];
      l01_q <= l01_full[H-1:0];
      l10_q <= l10_full[H-1:0];
      sq4_q <= sq_sum[SQ_W-1:MCH_DEROT_SQ_SHIFT];
      mhi2_4_q <= mhi2_q;
      ramp4_q <= ramp3_q;
      cprod_q <= c00_q + {c01_q + c10_q, {H{1'b0}}};
      clear4_q <= clear3_q;
      apply4_q <= apply3_q;
    end
  end

  // stage 5: linear term, q = floor(m^2 / 2^18), phase offset of the window
  reg  [P-1:0] lin5_q;
  reg  [P-1:0] q5_q;
  reg  [P-1:0] ramp5_q;
  reg  [P-1:0] offset5_q;
  reg  [P-1:0] offset_q;

  wire [P-1:0] offset_next = clear4_q ? {P{1'b0}} : (apply4_q ? offset_q + cprod_q : offset_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lin5_q <= {P{1'b0}};
      q5_q <= {P{1'b0}};
      ramp5_q <= {P{1'b0}};
      offset5_q <= {P{1'b0}};
      offset_q <= {P{1'b0}};
    end else begin
      lin5_q <= l00_q + {l01_q + l10_q, {H{1'b0}}};
      q5_q <= {{(P - SQ_W + MCH_DEROT_SQ_SHIFT) {1'b0}}, sq4_q}
              + {mhi2_4_q, {(P - 2 * MHI) {1'b0}}};
      ramp5_q <= ramp4_q;
      offset5_q <= offset_next;
      if (clear4_q || apply4_q) begin
        offset_q <= offset_next;
      end
    end
  end

  // stage 6: ramp pieces, a signed by q unsigned
  reg  [P-1:0] r00_q;
  // Bits of the ramp pieces above 2^39 never reach the phase.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  P:0] r01_q;
  reg  [  P:0] r10_q;
  reg  [  P:0] r11_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [P-1:0] lin6_q;
  reg  [P-1:0] offset6_q;

  wire [  H:0] a_lo = {1'b0, ramp5_q[H-1:0]};
  wire [  H:0] a_hi = {ramp5_q[P-1], ramp5_q[P-1:H]};
  wire [  H:0] q_lo = {1'b0, q5_q[H-1:0]};
  wire [  H:0] q_hi = {1'b0, q5_q[P-1:H]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r00_q <= {P{1'b0}};
      r01_q <= {(P + 1) {1'b0}};
      r10_q <= {(P + 1) {1'b0}};
      r11_q <= {(P + 1) {1'b0}};
      lin6_q <= {P{1'b0}};
      offset6_q <= {P{1'b0}};
    end else begin
      r00_q <= ramp5_q[H-1:0] * q5_q[H-1:0];
      r01_q <= $signed(a_lo) * $signed(q_hi);
      r10_q <= $signed(a_hi) * $signed(q_lo);
      r11_q <= $signed(a_hi) * $signed(q_hi);
      lin6_q <= lin5_q;
      offset6_q <= offset5_q;
    end
  end

  // stage 7: ramp term modulo 2^39
  reg [P-1:0] rs7_q;
  reg [P-1:0] lin7_q;
  reg [P-1:0] offset7_q;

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
      rs7_q <= {P{1'b0}};
      lin7_q <= {P{1'b0}};
      offset7_q <= {P{1'b0}};
    end else begin
      rs7_q <= ramp_sum[RS_W-1:RS_W-P];
      lin7_q <= lin6_q;
      offset7_q <= offset6_q;
    end
  end

  // stage 8: rounded phase
  reg [MCH_DEROT_IDX_W-1:0] idx8_q;

  // Only the top bits of the rounded phase address the table.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P-1:0] phase = lin7_q - offset7_q + rs7_q + MCH_DEROT_PHASE_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx8_q <= {MCH_DEROT_IDX_W{1'b0}};
    end else begin
      idx8_q <= phase[P-1:P-MCH_DEROT_IDX_W];
    end
  end

  assign nco_idx = idx8_q;

endmodule
