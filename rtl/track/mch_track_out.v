// Output pass of tracking: data symbols from the reorder buffer wait in a short queue until
// their estimate is ready, then every bin is classified and rotated by the symbol's phase
// ramp and sent to the channel estimator. The pipeline holds as a whole on backpressure.
module mch_track_out (
    clk,
    rst_n,
    out_nat_valid,
    out_nat_ready,
    out_nat_data,
    out_nat_bin,
    out_nat_first,
    out_nat_last,
    out_nat_tag,
    out_rec_valid,
    out_rec_data,
    out_rec_pop,
    out_cy_valid,
    out_cy_ready,
    out_cy_data,
    out_cy_bin,
    out_cy_class,
    out_cy_first,
    out_cy_last,
    out_cy_tag
);

  `include "mch_all.vh"
  `include "mch_track.vh"

  localparam integer REC_W = MCH_TRK_ANG_W + MCH_TRK_RAMP_W + MCH_USED_W + MCH_DESC_PSPACE_W + MCH_PAT_W;
  localparam integer DATA_W = MCH_CHAINS * MCH_CPLX_W;
  localparam integer BEAT_W = DATA_W + MCH_BIN_W + 2 + MCH_TAG_W;
  localparam integer STAGES = 9;

  input wire clk;
  input wire rst_n;
  input wire out_nat_valid;
  output wire out_nat_ready;
  input wire [DATA_W-1:0] out_nat_data;
  input wire [MCH_BIN_W-1:0] out_nat_bin;
  input wire out_nat_first;
  input wire out_nat_last;
  input wire [MCH_TAG_W-1:0] out_nat_tag;
  input wire out_rec_valid;
  input wire [REC_W-1:0] out_rec_data;
  output wire out_rec_pop;
  output wire out_cy_valid;
  input wire out_cy_ready;
  output wire [DATA_W-1:0] out_cy_data;
  output wire [MCH_BIN_W-1:0] out_cy_bin;
  output wire [MCH_CLASS_W-1:0] out_cy_class;
  output wire out_cy_first;
  output wire out_cy_last;
  output wire [MCH_TAG_W-1:0] out_cy_tag;

  wire advance;
  wire nat_push;
  wire beat_pop;
  wire [BEAT_W-1:0] head_beat;
  wire beat_empty;
  wire [MCH_TRK_NAT_AW:0] beat_count;
  wire [REC_W-1:0] head_rec;
  wire rec_empty;
  // the estimate queue cannot overflow, because the estimate half counts what is outstanding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_TRK_EST_AW:0] rec_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DATA_W-1:0] head_data;
  wire [MCH_BIN_W-1:0] head_bin;
  wire head_first;
  wire head_last;
  wire [MCH_TAG_W-1:0] head_tag;
  wire head_plain;

  // beat queue
  assign out_nat_ready = beat_count < MCH_TRK_NAT_DEPTH[MCH_TRK_NAT_AW:0];
  assign nat_push = out_nat_valid & out_nat_ready;

  mch_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(MCH_TRK_NAT_DEPTH),
      .AW(MCH_TRK_NAT_AW)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(nat_push),
      .fifo_in({out_nat_tag, out_nat_first, out_nat_last, out_nat_bin, out_nat_data}),
      .fifo_pop(beat_pop),
      .fifo_out(head_beat),
      .fifo_empty(beat_empty),
      .fifo_count(beat_count)
  );

  mch_fifo #(
      .WIDTH(REC_W),
      .DEPTH(MCH_TRK_EST_DEPTH),
      .AW(MCH_TRK_EST_AW)
  ) u_records (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(out_rec_valid),
      .fifo_in(out_rec_data),
      .fifo_pop(out_rec_pop),
      .fifo_out(head_rec),
      .fifo_empty(rec_empty),
      .fifo_count(rec_count)
  );

  assign {head_tag, head_first, head_last, head_bin, head_data} = head_beat;

  // a bad window's beat needs no estimate and passes unrotated
  assign head_plain = head_tag[MCH_TAG_BAD_BIT] |
      (head_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] != MCH_KIND_DATA);
  assign beat_pop = advance & ~beat_empty & (head_plain | ~rec_empty);
  assign out_rec_pop = beat_pop & ~head_plain & head_last;

  // pipeline registers, all moving on advance
  reg [STAGES:1] valid_pipe;
  reg [STAGES:1] plain_pipe;
  reg [STAGES:1] first_pipe;
  reg [STAGES:1] last_pipe;
  reg [MCH_BIN_W-1:0] bin_pipe[1:STAGES];
  reg [MCH_TAG_W-1:0] tag_pipe[1:STAGES];
  reg [DATA_W-1:0] data_pipe[1:STAGES];
  reg [MCH_CLASS_W-1:0] class_pipe[5:STAGES];
  reg [MCH_TRK_ANG_W-1:0] angle_s1;
  reg [MCH_TRK_RAMP_W-1:0] ramp_s1;
  reg [MCH_TRK_RAMP_W-1:0] ramp_s2;
  reg [MCH_TRK_ANG_W-1:0] angle_s2;
  reg [MCH_TRK_ANG_W-1:0] angle_s3;
  reg [MCH_USED_W-1:0] used_s1;
  reg [MCH_DESC_PSPACE_W-1:0] spacing_s1;
  reg [MCH_PAT_W-1:0] offset_s1;
  integer s;

  assign advance = ~(valid_pipe[STAGES] & ~out_cy_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {STAGES{1'b0}};
    end else if (advance) begin
      valid_pipe <= {valid_pipe[STAGES-1:1], beat_pop};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      plain_pipe <= {plain_pipe[STAGES-1:1], head_plain};
      first_pipe <= {first_pipe[STAGES-1:1], head_first};
      last_pipe <= {last_pipe[STAGES-1:1], head_last};
      bin_pipe[1] <= head_bin;
      tag_pipe[1] <= head_tag;
      data_pipe[1] <= head_data;
      for (s = 2; s <= STAGES; s = s + 1) begin
        bin_pipe[s]  <= bin_pipe[s-1];
        tag_pipe[s]  <= tag_pipe[s-1];
        data_pipe[s] <= data_pipe[s-1];
      end
      {angle_s1, ramp_s1, used_s1, spacing_s1, offset_s1} <= head_rec;
      ramp_s2 <= ramp_s1;
      angle_s2 <= angle_s1;
      angle_s3 <= angle_s2;
    end
  end

  // classification
  wire [MCH_TRK_K_W-1:0] k_s2;
  wire [MCH_CLASS_W-1:0] class_s4;
  // the output pass needs the class only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_LATTICE_W-1:0] index_s4;
  wire lower_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  mch_track_lattice u_lattice (
      .clk(clk),
      .lat_advance(advance),
      .lat_bin(bin_pipe[1]),
      .lat_nlog2(tag_pipe[1][MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W]),
      .lat_used(used_s1),
      .lat_spacing(spacing_s1),
      .lat_offset(offset_s1),
      .lat_k_s1(k_s2),
      .lat_class(class_s4),
      .lat_index(index_s4),
      .lat_lower(lower_s4)
  );

  always @(posedge clk) begin
    if (advance) begin
      class_pipe[5] <= class_s4;
      for (s = 6; s <= STAGES; s = s + 1) begin
        class_pipe[s] <= class_pipe[s-1];
      end
    end
  end

  // correction phase (256 th + k r) mod 2^24, rounded to the table index
  // the products and the sum are kept modulo 2^24
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [MCH_TRK_K_W+MCH_TRK_HALF_W:0] ramp_lo_s3;
  reg signed [MCH_TRK_K_W+MCH_TRK_HALF_W:0] ramp_hi_s3;
  wire [MCH_TRK_RAMP_W-1:0] phase_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MCH_TRK_RAMP_W-1:0] phase_s4;
  reg [MCH_TRK_IDX_W-1:0] index_s5;
  wire [MCH_TRK_TRIG_W-1:0] cos_s7;
  wire [MCH_TRK_TRIG_W-1:0] sin_s7;
  wire [DATA_W-1:0] rotated_s9;

  assign phase_rounded = phase_s4 + 24'd8192;

  always @(posedge clk) begin
    if (advance) begin
      ramp_lo_s3 <= $signed(k_s2) * $signed({1'b0, ramp_s2[MCH_TRK_HALF_W-1:0]});
      ramp_hi_s3 <= $signed(k_s2) * $signed({1'b0, ramp_s2[MCH_TRK_RAMP_W-1:MCH_TRK_HALF_W]});
      phase_s4 <= {angle_s3, 8'd0} + ramp_lo_s3[MCH_TRK_RAMP_W-1:0] +
          {ramp_hi_s3[MCH_TRK_HALF_W-1:0], {MCH_TRK_HALF_W{1'b0}}};
      index_s5 <= phase_rounded[MCH_TRK_RAMP_W-1-:MCH_TRK_IDX_W];
    end
  end

  mch_track_sincos u_sincos (
      .clk(clk),
      .sc_advance(advance),
      .sc_index(index_s5),
      .sc_cos(cos_s7),
      .sc_sin(sin_s7)
  );

  mch_track_rot u_rot (
      .clk(clk),
      .rot_advance(advance),
      .rot_in(data_pipe[7]),
      .rot_cos(cos_s7),
      .rot_sin(sin_s7),
      .rot_out(rotated_s9)
  );

  assign out_cy_valid = valid_pipe[STAGES];
  assign out_cy_data  = plain_pipe[STAGES] ? data_pipe[STAGES] : rotated_s9;
  assign out_cy_bin   = bin_pipe[STAGES];
  assign out_cy_class = plain_pipe[STAGES] ? MCH_CLASS_NULL : class_pipe[STAGES];
  assign out_cy_first = first_pipe[STAGES];
  assign out_cy_last  = last_pipe[STAGES];
  assign out_cy_tag   = tag_pipe[STAGES];

endmodule
