// Noise variance of each chain from the interior residual power of the smoothing
// sweep: nv = acc 2^18 / (V Qs M) rounded, saturated to 16 bits. The denominator
// is formed by two 14 x 13 products, and the four chains share it in four
// restoring dividers that take one quotient bit a cycle on a 40-bit remainder.
module mch_chest_noise (
    clk,
    rst_n,
    noise_start,
    noise_vq,
    noise_count,
    noise_mask,
    noise_acc,
    noise_done,
    noise_nv
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  input wire clk;
  input wire rst_n;
  input wire noise_start;
  input wire [MCH_CHEST_VQ_W-1:0] noise_vq;
  input wire [MCH_CHEST_COUNT_W-1:0] noise_count;
  input wire [MCH_CHAINS-1:0] noise_mask;
  input wire [MCH_CHAINS*MCH_CHEST_NVACC_W-1:0] noise_acc;
  output reg noise_done;
  output reg [MCH_CHAINS*MCH_NV_W-1:0] noise_nv;

  localparam integer LO_W = 13;
  localparam integer HI_W = MCH_CHEST_VQ_W - LO_W;
  localparam integer REM_W = MCH_CHEST_DEN_W;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PROD = 3'd1;
  localparam [2:0] ST_SUM = 3'd2;
  localparam [2:0] ST_LOAD = 3'd3;
  localparam [2:0] ST_DIV = 3'd4;
  localparam [2:0] ST_OUT = 3'd5;
  localparam [4:0] STEP_LAST = 5'd16;
  localparam integer QUO_W = MCH_NV_W + 1;
  localparam integer HALF_W = REM_W / 2;

  integer c;
  integer k;

  reg [2:0] state_q;
  reg [4:0] step_q;

  // denominator V Qs M
  reg [HI_W-1:0] vq_hi_s1;
  reg [LO_W-1:0] vq_lo_s1;
  reg [MCH_CHEST_COUNT_W-1:0] count_s1;
  reg [HI_W+MCH_CHEST_COUNT_W-1:0] prod_hi_s2;
  reg [LO_W+MCH_CHEST_COUNT_W-1:0] prod_lo_s2;
  reg [REM_W-1:0] den_q;

  always @(posedge clk) begin
    if (noise_start) begin
      vq_hi_s1 <= noise_vq[MCH_CHEST_VQ_W-1:LO_W];
      vq_lo_s1 <= noise_vq[LO_W-1:0];
      count_s1 <= noise_count;
    end
    prod_hi_s2 <= vq_hi_s1 * count_s1;
    prod_lo_s2 <= vq_lo_s1 * count_s1;
  end

  // per-chain restoring division
  reg [MCH_CHEST_NVACC_W-1:0] acc_q[0:MCH_CHAINS-1];
  reg [REM_W-1:0] rem_q[0:MCH_CHAINS-1];
  reg [QUO_W-1:0] quo_q[0:MCH_CHAINS-1];
  reg [MCH_CHAINS-1:0] sat_q;
  reg den_zero_q;

  wire [REM_W-1:0] rem_twice[0:MCH_CHAINS-1];
  wire rem_fits[0:MCH_CHAINS-1];
  wire [REM_W-1:0] acc_scaled[0:MCH_CHAINS-1];
  wire [MCH_NV_W-1:0] quo_rounded[0:MCH_CHAINS-1];

  genvar ch;
  generate
    for (ch = 0; ch < MCH_CHAINS; ch = ch + 1) begin : g_div
      // the remainder stays below the denominator, which is below 2^39
      assign rem_twice[ch] = {rem_q[ch][REM_W-2:0], 1'b0};
      assign rem_fits[ch] = (rem_twice[ch] >= den_q);
      assign acc_scaled[ch] = {{(REM_W - MCH_CHEST_NVACC_W - 2) {1'b0}}, acc_q[ch], 2'd0};
      // one quotient bit more than the word, rounded half up
      assign quo_rounded[ch] = quo_q[ch][QUO_W-1:1] + {{(MCH_NV_W - 1) {1'b0}}, quo_q[ch][0]};
    end
  endgenerate

  // Saturation test in two stages of half-width compares. Its operands hold still
  // from the denominator's sum to the output, so it is settled long before it is
  // used, and it shares no comparator with the division step.
  reg [MCH_CHAINS-1:0] sat_hi_gt_s1;
  reg [MCH_CHAINS-1:0] sat_hi_eq_s1;
  reg [MCH_CHAINS-1:0] sat_lo_ge_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_hi_gt_s1 <= {MCH_CHAINS{1'b0}};
      sat_hi_eq_s1 <= {MCH_CHAINS{1'b0}};
      sat_lo_ge_s1 <= {MCH_CHAINS{1'b0}};
      sat_q <= {MCH_CHAINS{1'b0}};
    end else begin
      for (k = 0; k < MCH_CHAINS; k = k + 1) begin
        sat_hi_gt_s1[k] <= (acc_scaled[k][REM_W-1:HALF_W] > den_q[REM_W-1:HALF_W]);
        sat_hi_eq_s1[k] <= (acc_scaled[k][REM_W-1:HALF_W] == den_q[REM_W-1:HALF_W]);
        sat_lo_ge_s1[k] <= (acc_scaled[k][HALF_W-1:0] >= den_q[HALF_W-1:0]);
      end
      sat_q <= sat_hi_gt_s1 | (sat_hi_eq_s1 & sat_lo_ge_s1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      step_q <= 5'd0;
      den_q <= {REM_W{1'b0}};
      den_zero_q <= 1'b0;
      noise_done <= 1'b0;
      noise_nv <= {(MCH_CHAINS * MCH_NV_W) {1'b0}};
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        acc_q[c] <= {MCH_CHEST_NVACC_W{1'b0}};
        rem_q[c] <= {REM_W{1'b0}};
        quo_q[c] <= {QUO_W{1'b0}};
      end
    end else begin
      noise_done <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (noise_start) begin
            for (c = 0; c < MCH_CHAINS; c = c + 1) begin
              acc_q[c] <= noise_acc[c*MCH_CHEST_NVACC_W+:MCH_CHEST_NVACC_W];
            end
            state_q <= ST_PROD;
          end
        end
        ST_PROD: begin
          state_q <= ST_SUM;
        end
        ST_SUM: begin
          den_q   <= {prod_hi_s2, {LO_W{1'b0}}} + {{(REM_W - LO_W - MCH_CHEST_COUNT_W) {1'b0}}, prod_lo_s2};
          state_q <= ST_LOAD;
        end
        ST_LOAD: begin
          den_zero_q <= (den_q == {REM_W{1'b0}});
          for (c = 0; c < MCH_CHAINS; c = c + 1) begin
            rem_q[c] <= acc_scaled[c];
            quo_q[c] <= {QUO_W{1'b0}};
          end
          step_q  <= 5'd0;
          state_q <= ST_DIV;
        end
        ST_DIV: begin
          for (c = 0; c < MCH_CHAINS; c = c + 1) begin
            quo_q[c] <= {quo_q[c][QUO_W-2:0], rem_fits[c]};
            rem_q[c] <= rem_fits[c] ? (rem_twice[c] - den_q) : rem_twice[c];
          end
          step_q <= step_q + 5'd1;
          if (step_q == STEP_LAST) begin
            state_q <= ST_OUT;
          end
        end
        default: begin
          for (c = 0; c < MCH_CHAINS; c = c + 1) begin
            if (!noise_mask[c]) begin
              noise_nv[c*MCH_NV_W+:MCH_NV_W] <= {MCH_NV_W{1'b0}};
            end else if (den_zero_q || sat_q[c]) begin
              noise_nv[c*MCH_NV_W+:MCH_NV_W] <= {MCH_NV_W{1'b1}};
            end else if (quo_q[c] == {QUO_W{1'b1}}) begin
              noise_nv[c*MCH_NV_W+:MCH_NV_W] <= {MCH_NV_W{1'b1}};
            end else if (quo_q[c][QUO_W-1:1] == {MCH_NV_W{1'b0}}) begin
              noise_nv[c*MCH_NV_W+:MCH_NV_W] <= {{(MCH_NV_W - 1) {1'b0}}, 1'b1};
            end else begin
              noise_nv[c*MCH_NV_W+:MCH_NV_W] <= quo_rounded[c];
            end
          end
          noise_done <= 1'b1;
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
