// Gain compensation of one chain's detector input. Each sample is rescaled by the loop offset it
// lost or gained since the reference sample (the first of the configuration, then the relatch
// sample), in 0.5 dB codes, with a 12-entry mantissa table and a shift. The three stages stand in
// for the delay line's alignment, so the detector's latency does not change.
module mch_cdet_comp (
    clk,
    rst_n,
    comp_in_valid,
    comp_in_take,
    comp_in_data,
    comp_in_offset,
    comp_out_data
);

  `include "mch_all.vh"
  `include "mch_cond.vh"
  `include "mch_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire comp_in_valid;
  input wire comp_in_take;
  input wire [MCH_SAMPLE_W-1:0] comp_in_data;
  input wire [MCH_COND_OFFSET_W-1:0] comp_in_offset;
  output wire [MCH_SAMPLE_W-1:0] comp_out_data;

  localparam integer XW = MCH_ADC_W;
  localparam integer OW = MCH_COND_OFFSET_W;
  localparam integer MW = MCH_ACQ_COMP_MANT_W;
  localparam integer PW = XW + MW + 1;
  localparam integer SW = PW + MCH_ACQ_COMP_SHIFT_MAX;
  localparam integer TW = SW - MCH_ACQ_COMP_FRAC;
  localparam integer ShW = 5;
  localparam integer RoundBit = MCH_ACQ_COMP_FRAC - 1;
  localparam signed [OW-1:0] Limit = MCH_ACQ_COMP_LIMIT[OW-1:0];
  localparam integer SpanI = 2 * MCH_ACQ_COMP_LIMIT;
  localparam [7:0] Span = SpanI[7:0];

  // mantissa 10^(j/40) in Q14
  function automatic [MW-1:0] mantissa(input [3:0] j);
    begin
      case (j)
        4'd0: mantissa = 15'd16384;
        4'd1: mantissa = 15'd17355;
        4'd2: mantissa = 15'd18383;
        4'd3: mantissa = 15'd19472;
        4'd4: mantissa = 15'd20626;
        4'd5: mantissa = 15'd21848;
        4'd6: mantissa = 15'd23143;
        4'd7: mantissa = 15'd24514;
        4'd8: mantissa = 15'd25967;
        4'd9: mantissa = 15'd27506;
        4'd10: mantissa = 15'd29135;
        default: mantissa = 15'd30862;
      endcase
    end
  endfunction

  // k + 96 = 12 (e + 8) + j, found by comparison against multiples of 12
  // The remainder is below 12, so only its low four bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [ShW+3:0] split(input [7:0] value);
    integer m;
    reg [7:0] multiple;
    reg [7:0] rest;
    begin
      split = {{ShW{1'b0}}, value[3:0]};
      multiple = 8'd0;
      for (m = 1; m <= 16; m = m + 1) begin
        multiple = multiple + 8'd12;
        rest = value - multiple;
        if (value >= multiple) begin
          split = {m[ShW-1:0], rest[3:0]};
        end
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [XW-1:0] sat12(input [TW-1:0] v);
    begin
      if ($signed(v) > $signed({{(TW - XW + 1) {1'b0}}, {(XW - 1) {1'b1}}})) begin
        sat12 = {1'b0, {(XW - 1) {1'b1}}};
      end else if ($signed(v) < $signed({{(TW - XW + 1) {1'b1}}, {(XW - 1) {1'b0}}})) begin
        sat12 = {1'b1, {(XW - 1) {1'b0}}};
      end else begin
        sat12 = v[XW-1:0];
      end
    end
  endfunction

  // reference offset and code difference
  reg [OW-1:0] ref_q;

  wire [OW-1:0] ref_now = comp_in_take ? comp_in_offset : ref_q;
  wire [OW-1:0] diff = ref_now - comp_in_offset;
  wire [7:0] biased = ($signed(
      diff
  ) > Limit) ? Span : (($signed(
      diff
  ) < -Limit) ? 8'd0 : diff[7:0] + Limit[7:0]);
  wire [ShW+3:0] parts = split(biased);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_q <= {OW{1'b0}};
    end else if (comp_in_valid && comp_in_take) begin
      ref_q <= comp_in_offset;
    end
  end

  // table and shift
  reg [ MW-1:0] mant_s1;
  reg [ShW-1:0] shift_s1;
  reg [ XW-1:0] i_s1;
  reg [ XW-1:0] q_s1;

  always @(posedge clk) begin
    mant_s1 <= mantissa(parts[3:0]);
    shift_s1 <= parts[ShW+3:4];
    i_s1 <= comp_in_data[0+:XW];
    q_s1 <= comp_in_data[XW+:XW];
  end

  // products
  reg [ PW-1:0] prod_i_s2;
  reg [ PW-1:0] prod_q_s2;
  reg [ShW-1:0] shift_s2;

  always @(posedge clk) begin
    prod_i_s2 <= $signed(i_s1) * $signed({1'b0, mant_s1});
    prod_q_s2 <= $signed(q_s1) * $signed({1'b0, mant_s1});
    shift_s2  <= shift_s1;
  end

  // shift, rounding and saturation
  reg  [XW-1:0] out_i_s3;
  reg  [XW-1:0] out_q_s3;

  wire [SW-1:0] round_half = {{(SW - RoundBit - 1) {1'b0}}, 1'b1, {RoundBit{1'b0}}};
  // The rounding fraction below bit 22 is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SW-1:0] scaled_i = ({{(SW - PW) {prod_i_s2[PW-1]}}, prod_i_s2} << shift_s2) + round_half;
  wire [SW-1:0] scaled_q = ({{(SW - PW) {prod_q_s2[PW-1]}}, prod_q_s2} << shift_s2) + round_half;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    out_i_s3 <= sat12(scaled_i[SW-1:MCH_ACQ_COMP_FRAC]);
    out_q_s3 <= sat12(scaled_q[SW-1:MCH_ACQ_COMP_FRAC]);
  end

  assign comp_out_data = {out_q_s3, out_i_s3};

endmodule
