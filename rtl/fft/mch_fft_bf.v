// One radix-2 delay-feedback butterfly stage of the FFT, four chains in lockstep.
// In the first half of each 2D block the input goes into the feedback delay and the
// delay's output (the differences of the previous block) leaves the stage. In the
// second half the stage adds and subtracts the input and the delayed sample: the sum
// leaves and the difference goes back into the delay. Odd stages also rotate the
// later input by -j in the second half of each 4D block and halve with rounding.
module mch_fft_bf (
    clk,
    rst_n,
    bf_step,
    bf_in_valid,
    bf_in_first,
    bf_in_pos,
    bf_in_data,
    bf_out_valid,
    bf_out_first,
    bf_out_pos,
    bf_out_data
);

  parameter integer STAGE = 0;

  `include "mch_all.vh"
  `include "mch_fft.vh"

  localparam integer SPAN = 1 << (MCH_FFT_STAGES - 1 - STAGE);
  localparam integer HALVE = STAGE % 2;
  localparam integer HALF_BIT = MCH_FFT_STAGES - 1 - STAGE;
  localparam integer ROT_BIT = (HALVE != 0) ? MCH_FFT_STAGES - STAGE : 0;
  localparam integer DATA_W = MCH_CHAINS * MCH_FFT_ICPLX_W;
  localparam integer SUM_W = MCH_FFT_INT_W + 2;
  localparam signed [SUM_W-1:0] SAT_MAX = (1 << (MCH_FFT_INT_W - 1)) - 1;
  localparam signed [SUM_W-1:0] SAT_MIN = -(1 << (MCH_FFT_INT_W - 1));

  input wire clk;
  input wire rst_n;
  input wire bf_step;
  input wire bf_in_valid;
  input wire bf_in_first;
  input wire [MCH_FFT_POS_W-1:0] bf_in_pos;
  input wire [DATA_W-1:0] bf_in_data;
  output reg bf_out_valid;
  output reg bf_out_first;
  output reg [MCH_FFT_POS_W-1:0] bf_out_pos;
  output reg [DATA_W-1:0] bf_out_data;

  wire second_half;
  wire rotate;
  wire [DATA_W-1:0] delay_out;
  wire [DATA_W-1:0] delay_in;
  wire [DATA_W-1:0] sum_data;
  wire [DATA_W-1:0] diff_data;
  wire delay_valid;
  wire delay_first;
  wire ctrl_warm;
  wire head_valid;

  assign second_half = bf_in_valid & bf_in_pos[HALF_BIT];
  assign rotate = (HALVE != 0) & bf_in_pos[ROT_BIT];

  // saturate a SUM_W value to the internal width
  function [MCH_FFT_INT_W-1:0] sat_int;
    input signed [SUM_W-1:0] value;
    begin
      if (value > SAT_MAX) begin
        sat_int = SAT_MAX[MCH_FFT_INT_W-1:0];
      end else if (value < SAT_MIN) begin
        sat_int = SAT_MIN[MCH_FFT_INT_W-1:0];
      end else begin
        sat_int = value[MCH_FFT_INT_W-1:0];
      end
    end
  endfunction

  // sign extension to the sum width
  function [SUM_W-1:0] extend;
    input [MCH_FFT_INT_W-1:0] value;
    begin
      extend = {{(SUM_W - MCH_FFT_INT_W) {value[MCH_FFT_INT_W-1]}}, value};
    end
  endfunction

  // butterflies
  genvar c;
  generate
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin : g_chain
      wire signed [SUM_W-1:0] u_re;
      wire signed [SUM_W-1:0] u_im;
      wire signed [SUM_W-1:0] v_re;
      wire signed [SUM_W-1:0] v_im;
      wire signed [SUM_W-1:0] half_lsb;
      wire signed [SUM_W-1:0] sum_re;
      wire signed [SUM_W-1:0] sum_im;
      wire signed [SUM_W-1:0] diff_re;
      wire signed [SUM_W-1:0] diff_im;
      wire signed [SUM_W-1:0] sum_re_scaled;
      wire signed [SUM_W-1:0] sum_im_scaled;
      wire signed [SUM_W-1:0] diff_re_scaled;
      wire signed [SUM_W-1:0] diff_im_scaled;

      assign u_re = extend(delay_out[c*MCH_FFT_ICPLX_W+:MCH_FFT_INT_W]);
      assign u_im = extend(delay_out[c*MCH_FFT_ICPLX_W+MCH_FFT_INT_W+:MCH_FFT_INT_W]);
      assign v_re = extend(bf_in_data[c*MCH_FFT_ICPLX_W+:MCH_FFT_INT_W]);
      assign v_im = extend(bf_in_data[c*MCH_FFT_ICPLX_W+MCH_FFT_INT_W+:MCH_FFT_INT_W]);
      assign half_lsb = (HALVE != 0) ? 1 : 0;

      // The -j rotation only swaps the operands and flips add and subtract, so each
      // output keeps one adder with the rounding constant as a third input.
      assign sum_re = rotate ? u_re + v_im + half_lsb : u_re + v_re + half_lsb;
      assign diff_re = rotate ? u_re - v_im + half_lsb : u_re - v_re + half_lsb;
      assign sum_im = rotate ? u_im - v_re + half_lsb : u_im + v_im + half_lsb;
      assign diff_im = rotate ? u_im + v_re + half_lsb : u_im - v_im + half_lsb;

      assign sum_re_scaled = sum_re >>> HALVE;
      assign sum_im_scaled = sum_im >>> HALVE;
      assign diff_re_scaled = diff_re >>> HALVE;
      assign diff_im_scaled = diff_im >>> HALVE;

      assign sum_data[c*MCH_FFT_ICPLX_W+:MCH_FFT_ICPLX_W] = {
        sat_int(sum_im_scaled), sat_int(sum_re_scaled)
      };
      assign diff_data[c*MCH_FFT_ICPLX_W+:MCH_FFT_ICPLX_W] = {
        sat_int(diff_im_scaled), sat_int(diff_re_scaled)
      };
    end
  endgenerate

  assign delay_in = second_half ? diff_data : bf_in_data;

  // feedback delays, one per chain and one for the control bits
  wire [MCH_CHAINS-1:0] data_warm;

  generate
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin : g_delay
      mch_fft_delay #(
          .DEPTH(SPAN),
          .WIDTH(MCH_FFT_ICPLX_W),
          .RAM_MIN_DEPTH(MCH_FFT_RAM_MIN_DEPTH)
      ) u_data_delay (
          .clk(clk),
          .rst_n(rst_n),
          .dl_step(bf_step),
          .dl_in(delay_in[c*MCH_FFT_ICPLX_W+:MCH_FFT_ICPLX_W]),
          .dl_out(delay_out[c*MCH_FFT_ICPLX_W+:MCH_FFT_ICPLX_W]),
          .dl_warm(data_warm[c])
      );
    end
  endgenerate

  mch_fft_delay #(
      .DEPTH(SPAN),
      .WIDTH(2),
      .RAM_MIN_DEPTH(MCH_FFT_RAM_MIN_DEPTH)
  ) u_ctrl_delay (
      .clk(clk),
      .rst_n(rst_n),
      .dl_step(bf_step),
      .dl_in({bf_in_first, bf_in_valid}),
      .dl_out({delay_first, delay_valid}),
      .dl_warm(ctrl_warm)
  );

  assign head_valid = delay_valid & ctrl_warm & (&data_warm);

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_out_valid <= 1'b0;
      bf_out_first <= 1'b0;
      bf_out_pos   <= {MCH_FFT_POS_W{1'b0}};
    end else if (bf_step) begin
      bf_out_valid <= head_valid;
      bf_out_first <= head_valid & delay_first;
      if (head_valid) begin
        bf_out_pos <= delay_first ? {MCH_FFT_POS_W{1'b0}} : bf_out_pos + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (bf_step) begin
      bf_out_data <= second_half ? sum_data : delay_out;
    end
  end

endmodule
