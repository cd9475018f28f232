// Pilot lattice classification of a natural bin index: signed subcarrier, used band, lattice
// index and pilot test, three register stages. The signed subcarrier is also given after the
// first stage so that phase products can start early.
module mch_track_lattice (
    clk,
    lat_advance,
    lat_bin,
    lat_nlog2,
    lat_used,
    lat_spacing,
    lat_offset,
    lat_k_s1,
    lat_class,
    lat_index,
    lat_lower
);

  `include "mch_all.vh"
  `include "mch_track.vh"

  input wire clk;
  input wire lat_advance;
  input wire [MCH_BIN_W-1:0] lat_bin;
  input wire [MCH_NLOG2_W-1:0] lat_nlog2;
  input wire [MCH_USED_W-1:0] lat_used;
  input wire [MCH_DESC_PSPACE_W-1:0] lat_spacing;
  input wire [MCH_PAT_W-1:0] lat_offset;
  output reg [MCH_TRK_K_W-1:0] lat_k_s1;
  output reg [MCH_CLASS_W-1:0] lat_class;
  output reg [MCH_LATTICE_W-1:0] lat_index;
  output reg lat_lower;

  localparam integer PROD_W = MCH_BIN_W + MCH_TRK_LRCP_W;

  wire [MCH_TRK_LRCP_W-1:0] recip;
  wire [MCH_BIN_W:0] size;
  wire upper_half;
  wire [MCH_TRK_K_W-1:0] k_now;
  wire [MCH_TRK_K_W-1:0] k_abs;

  reg [MCH_TRK_K_W-1:0] abs_s1;
  // the lattice index is the product over 2^20, below 512
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W-1:0] prod_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MCH_BIN_W-1:0] bin_s1;
  // the band edge is U/2
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MCH_USED_W-1:0] used_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MCH_DESC_PSPACE_W-1:0] spacing_s1;
  reg [MCH_PAT_W-1:0] offset_s1;
  reg [MCH_LATTICE_W-1:0] index_s2;
  reg [MCH_BIN_W-1:0] step_s2;
  reg is_used_s2;
  reg lower_s2;
  reg [MCH_BIN_W-1:0] bin_s2;
  reg [MCH_PAT_W-1:0] offset_s2;
  wire [MCH_BIN_W-1:0] residue_s2;

  mch_track_lrcp u_lrcp (
      .lrcp_spacing(lat_spacing),
      .lrcp_value  (recip)
  );

  // signed subcarrier
  assign size = {{MCH_BIN_W{1'b0}}, 1'b1} << lat_nlog2;
  assign upper_half = |(lat_bin & size[MCH_BIN_W:1]);
  assign k_now = upper_half ? ({1'b0, lat_bin} - size) : {1'b0, lat_bin};
  assign k_abs = k_now[MCH_TRK_K_W-1] ? -k_now : k_now;

  always @(posedge clk) begin
    if (lat_advance) begin
      lat_k_s1 <= k_now;
      abs_s1 <= k_abs;
      prod_s1 <= lat_bin * recip;
      bin_s1 <= lat_bin;
      used_s1 <= lat_used;
      spacing_s1 <= lat_spacing;
      offset_s1 <= lat_offset;

      index_s2 <= prod_s1[MCH_TRK_LRCP_SHIFT+:MCH_LATTICE_W];
      step_s2 <= prod_s1[MCH_TRK_LRCP_SHIFT+:MCH_LATTICE_W] * spacing_s1;
      is_used_s2 <= (abs_s1 != {MCH_TRK_K_W{1'b0}}) && (abs_s1 <= {2'b00, used_s1[MCH_USED_W-1:1]});
      lower_s2 <= lat_k_s1[MCH_TRK_K_W-1];
      bin_s2 <= bin_s1;
      offset_s2 <= offset_s1;

      lat_index <= index_s2;
      lat_lower <= lower_s2;
      if (!is_used_s2) begin
        lat_class <= MCH_CLASS_NULL;
      end else if (residue_s2 == {{(MCH_BIN_W - MCH_PAT_W) {1'b0}}, offset_s2}) begin
        lat_class <= MCH_CLASS_PILOT;
      end else begin
        lat_class <= MCH_CLASS_DATA;
      end
    end
  end

  assign residue_s2 = bin_s2 - step_s2;

endmodule
