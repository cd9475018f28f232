// Pilot geometry of a data symbol: the first and last pilot of each half band, found from N,
// U, Df and the lattice offset in a few register steps. They give twice the distance between
// the half-band centroids and twice the lower centroid, which set the slope and the CPE at k = 0.
module mch_track_geom (
    clk,
    rst_n,
    geo_start,
    geo_nlog2,
    geo_used,
    geo_spacing,
    geo_offset,
    geo_done,
    geo_span,
    geo_center
);

  `include "mch_all.vh"
  `include "mch_track.vh"

  input wire clk;
  input wire rst_n;
  input wire geo_start;
  input wire [MCH_NLOG2_W-1:0] geo_nlog2;
  // U is even, so its lowest bit is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCH_USED_W-1:0] geo_used;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MCH_DESC_PSPACE_W-1:0] geo_spacing;
  input wire [MCH_PAT_W-1:0] geo_offset;
  output wire geo_done;
  output wire [MCH_TRK_K_W+1:0] geo_span;
  output wire [MCH_TRK_K_W+1:0] geo_center;

  reg [5:0] geo_step;
  reg signed [MCH_TRK_K_W+1:0] span_q;
  reg signed [MCH_TRK_K_W+1:0] center_q;

  reg [MCH_BIN_W-1:0] geo_a;
  reg [MCH_BIN_W-1:0] geo_b;
  reg [MCH_BIN_W-1:0] geo_h;
  reg [MCH_BIN_W:0] geo_size;
  reg [MCH_PAT_W-1:0] geo_o;
  reg [MCH_DESC_PSPACE_W-1:0] geo_df;
  // quotients are the products over 2^20, and the residues stay below Df
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MCH_BIN_W+MCH_TRK_LRCP_W-1:0] geo_pa;
  reg [MCH_BIN_W+MCH_TRK_LRCP_W-1:0] geo_pb;
  reg [MCH_BIN_W+MCH_TRK_LRCP_W-1:0] geo_ph;
  reg [MCH_LATTICE_W+MCH_DESC_PSPACE_W-1:0] geo_qa;
  reg [MCH_LATTICE_W+MCH_DESC_PSPACE_W-1:0] geo_qb;
  reg [MCH_LATTICE_W+MCH_DESC_PSPACE_W-1:0] geo_qh;
  reg [MCH_DESC_PSPACE_W-1:0] geo_ra;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MCH_DESC_PSPACE_W-1:0] geo_rb;
  reg [MCH_DESC_PSPACE_W-1:0] geo_rh;
  wire [MCH_TRK_LRCP_W-1:0] geo_recip;
  reg [MCH_TRK_LRCP_W-1:0] geo_recip_q;
  wire [MCH_BIN_W:0] first_lo;
  wire [MCH_BIN_W:0] last_lo;
  wire [MCH_BIN_W:0] first_hi;
  wire [MCH_BIN_W:0] last_hi;

  mch_track_lrcp u_geo_lrcp (
      .lrcp_spacing(geo_df),
      .lrcp_value  (geo_recip)
  );

  assign first_hi = (geo_o == {MCH_PAT_W{1'b0}}) ? {{(MCH_BIN_W + 1 - MCH_DESC_PSPACE_W) {1'b0}}, geo_df} :
      {{(MCH_BIN_W + 1 - MCH_PAT_W) {1'b0}}, geo_o};
  assign last_hi = {1'b0, geo_h} - residue_gap(geo_rh, geo_o, geo_df);
  assign first_lo = {1'b0, geo_a} + residue_gap({1'b0, geo_o}, geo_ra[MCH_PAT_W-1:0], geo_df);
  assign last_lo = {1'b0, geo_b} - residue_gap(geo_rb, geo_o, geo_df);

  // (x - y) mod Df for residues x, y below Df
  function [MCH_BIN_W:0] residue_gap;
    input [MCH_DESC_PSPACE_W-1:0] upper;
    input [MCH_PAT_W-1:0] lower;
    input [MCH_DESC_PSPACE_W-1:0] spacing;
    begin
      if (upper >= {1'b0, lower}) begin
        residue_gap = {{(MCH_BIN_W + 1 - MCH_DESC_PSPACE_W) {1'b0}}, upper - {1'b0, lower}};
      end else begin
        residue_gap = {
          {(MCH_BIN_W + 1 - MCH_DESC_PSPACE_W) {1'b0}}, upper + spacing - {1'b0, lower}
        };
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo_step <= 6'd0;
    end else begin
      geo_step <= {geo_step[4:0], geo_start};
    end
  end

  always @(posedge clk) begin
    if (geo_start) begin
      geo_size <= {{MCH_BIN_W{1'b0}}, 1'b1} << geo_nlog2;
      geo_h <= {1'b0, geo_used[MCH_USED_W-1:1]};
      geo_o <= geo_offset;
      geo_df <= geo_spacing;
    end
    if (geo_step[0]) begin
      geo_a <= geo_size[MCH_BIN_W-1:0] - geo_h;
      geo_b <= geo_size[MCH_BIN_W-1:0] - 1'b1;
      geo_recip_q <= geo_recip;
    end
    if (geo_step[1]) begin
      geo_pa <= geo_a * geo_recip_q;
      geo_pb <= geo_b * geo_recip_q;
      geo_ph <= geo_h * geo_recip_q;
    end
    if (geo_step[2]) begin
      geo_qa <= geo_pa[MCH_TRK_LRCP_SHIFT+:MCH_LATTICE_W] * geo_df;
      geo_qb <= geo_pb[MCH_TRK_LRCP_SHIFT+:MCH_LATTICE_W] * geo_df;
      geo_qh <= geo_ph[MCH_TRK_LRCP_SHIFT+:MCH_LATTICE_W] * geo_df;
    end

    // the residues are below Df, so the low bits of the difference are enough
    if (geo_step[3]) begin
      geo_ra <= geo_a[MCH_DESC_PSPACE_W-1:0] - geo_qa[MCH_DESC_PSPACE_W-1:0];
      geo_rb <= geo_b[MCH_DESC_PSPACE_W-1:0] - geo_qb[MCH_DESC_PSPACE_W-1:0];
      geo_rh <= geo_h[MCH_DESC_PSPACE_W-1:0] - geo_qh[MCH_DESC_PSPACE_W-1:0];
    end
    if (geo_step[4]) begin
      span_q <= $signed(
          {2'b00, first_hi} + {2'b00, last_hi} + {1'b0, geo_size, 1'b0}
      ) - $signed(
          {2'b00, first_lo} + {2'b00, last_lo}
      );
      center_q <= $signed({2'b00, first_lo} + {2'b00, last_lo}) - $signed({1'b0, geo_size, 1'b0});
    end
  end

  assign geo_done   = geo_step[5];
  assign geo_span   = span_q;
  assign geo_center = center_q;

endmodule
