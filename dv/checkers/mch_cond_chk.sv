// Bound checker of the input conditioner: fixed latency, blanking, disabled chains, error pulses,
// the detector's unblanked copy
module mch_cond_chk (
    clk,
    rst_n,
    adc_valid,
    chain_en,
    out_valid,
    out_data,
    out_blank,
    out_raw,
    out_offset,
    tvalid_err,
    agc_gain
);

  `include "mch_all.vh"
  `include "mch_cond.vh"

  input wire clk;
  input wire rst_n;
  input wire [MCH_CHAINS-1:0] adc_valid;
  input wire [MCH_CHAINS-1:0] chain_en;
  input wire out_valid;
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] out_data;
  input wire [MCH_CHAINS-1:0] out_blank;
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] out_raw;
  input wire [MCH_CHAINS*MCH_COND_OFFSET_W-1:0] out_offset;
  input wire [MCH_CHAINS-1:0] tvalid_err;
  input wire [MCH_CHAINS*MCH_GAIN_W-1:0] agc_gain;

  wire slot = (adc_valid & chain_en) != 4'd0;

  // input slots of the last five cycles, and last cycle's inputs
  reg [4:0] slot_hist;
  reg [3:0] chain_en_q;
  reg [3:0] adc_valid_q;
  reg [31:0] agc_gain_q;
  reg [2:0] age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_hist <= 5'd0;
      chain_en_q <= 4'd0;
      adc_valid_q <= 4'd0;
      agc_gain_q <= 32'd0;
      age <= 3'd0;
    end else begin
      slot_hist   <= {slot_hist[3:0], slot};
      chain_en_q  <= chain_en;
      adc_valid_q <= adc_valid;
      agc_gain_q  <= agc_gain;
      if (age != 3'd7) age <= age + 3'd1;
    end
  end

  // every slot leaves five cycles later
  assert property (@(posedge clk) disable iff (!rst_n) age >= 3'd5 |-> out_valid == slot_hist[4])
  else $error("cond: output slot does not follow its input by five cycles");

  // a tvalid error names only enabled chains that missed a slot
  assert property (@(posedge clk) disable iff (!rst_n)
      age >= 3'd1 && tvalid_err != 4'd0 |->
      slot_hist[0] && (tvalid_err & ~chain_en_q) == 4'd0 && (tvalid_err & adc_valid_q) == 4'd0)
  else $error("cond: tvalid error without a missing sample");

  // blanked samples are zero, and so is every sample of a disabled chain
  genvar c;
  generate
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin : g_chain
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid && out_blank[c] |-> out_data[c*MCH_SAMPLE_W+:MCH_SAMPLE_W] == 24'd0)
      else $error("cond: blanked sample is not zero");
      assert property (@(posedge clk) disable iff (!rst_n)
          age >= 3'd1 && out_valid && !chain_en_q[c] |->
          out_data[c*MCH_SAMPLE_W+:MCH_SAMPLE_W] == 24'd0 && !out_blank[c])
      else $error("cond: disabled chain carries data");

      // the detector's copy differs only where the sample is blanked
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid && !out_blank[c] |->
          out_raw[c*MCH_SAMPLE_W+:MCH_SAMPLE_W] == out_data[c*MCH_SAMPLE_W+:MCH_SAMPLE_W])
      else $error("cond: unblanked copy differs from a sample that is not blanked");
      assert property (@(posedge clk) disable iff (!rst_n)
          age >= 3'd1 && out_valid && !chain_en_q[c] |->
          out_raw[c*MCH_SAMPLE_W+:MCH_SAMPLE_W] == 24'd0 &&
          out_offset[c*MCH_COND_OFFSET_W+:MCH_COND_OFFSET_W] == '0)
      else $error("cond: disabled chain carries a detector sample or an offset");
    end
  endgenerate

  // the gain word only changes together with an output beat
  assert property (@(posedge clk) disable iff (!rst_n)
      age >= 3'd1 && agc_gain != agc_gain_q |-> out_valid)
  else $error("cond: gain changed outside an output slot");

endmodule
