// Input conditioner: checks the four ADC streams against each other and against the sample-time
// input, then runs each chain through DC removal, IQ correction, blanking, the power meter and
// the AGC loop. Every slot in which an enabled chain is valid leaves the unit a fixed five
// cycles later, with its sample time, as one beat for all four chains. The DC estimates of all
// chains freeze after the first slot at or past an armed window's snapshot time, until the
// controller closes the window or holds its bound burst. An unheld snapshot slot marked old
// takes the estimate of two checkpoints back instead of learning.
module mch_cond (
    clk,
    rst_n,
    cond_adc_data,
    cond_adc_valid,
    cond_adc_time,
    cond_chain_en,
    cond_cfg,
    cond_hold,
    cond_preset_valid,
    cond_preset_gain,
    cond_dc_snap_valid,
    cond_dc_snap_time,
    cond_dc_snap_old,
    cond_dc_close,
    cond_dc_hold,
    cond_agc_gain,
    cond_out_valid,
    cond_out_time,
    cond_out_data,
    cond_out_blank,
    cond_out_raw,
    cond_out_offset,
    cond_tvalid_err,
    cond_time_err,
    cond_stat
);

  `include "mch_all.vh"
  `include "mch_cond.vh"

  input wire clk;
  input wire rst_n;
  input wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] cond_adc_data;
  input wire [MCH_CHAINS-1:0] cond_adc_valid;
  input wire [MCH_TIME_W-1:0] cond_adc_time;
  input wire [MCH_CHAINS-1:0] cond_chain_en;
  input wire [MCH_CHAINS*MCH_COND_CFG_W-1:0] cond_cfg;
  input wire [MCH_CHAINS-1:0] cond_hold;
  input wire [MCH_CHAINS-1:0] cond_preset_valid;
  input wire [MCH_GAIN_W-1:0] cond_preset_gain;
  input wire cond_dc_snap_valid;
  input wire [MCH_TIME_W-1:0] cond_dc_snap_time;
  input wire cond_dc_snap_old;
  input wire cond_dc_close;
  input wire cond_dc_hold;
  output wire [MCH_CHAINS*MCH_GAIN_W-1:0] cond_agc_gain;
  output wire cond_out_valid;
  output wire [MCH_TIME_W-1:0] cond_out_time;
  output wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] cond_out_data;
  output wire [MCH_CHAINS-1:0] cond_out_blank;
  output wire [MCH_CHAINS*MCH_SAMPLE_W-1:0] cond_out_raw;
  output wire [MCH_CHAINS*MCH_COND_OFFSET_W-1:0] cond_out_offset;
  output wire [MCH_CHAINS-1:0] cond_tvalid_err;
  output wire cond_time_err;
  output wire [MCH_CHAINS*MCH_COND_STAT_W-1:0] cond_stat;

  localparam integer HalfW = MCH_TIME_W / 2;
  localparam integer Stages = MCH_COND_LATENCY - 1;

  // input slot and checks
  wire [MCH_CHAINS-1:0] present = cond_adc_valid & cond_chain_en;
  wire slot = (present != {MCH_CHAINS{1'b0}});

  reg valid_s1;
  reg [MCH_CHAINS*MCH_SAMPLE_W-1:0] data_s1;
  reg [MCH_TIME_W-1:0] time_s1;
  reg [MCH_CHAINS-1:0] tvalid_err_q;
  reg time_err_q;
  reg seen_q;
  reg [HalfW-1:0] expect_lo_q;
  reg [HalfW-1:0] expect_hi_q;

  wire time_match = (time_s1[HalfW-1:0] == expect_lo_q)
                    & (time_s1[MCH_TIME_W-1:HalfW] == expect_hi_q);
  wire lo_wrap = (time_s1[HalfW-1:0] == {HalfW{1'b1}});

  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      data_s1 <= {(MCH_CHAINS * MCH_SAMPLE_W) {1'b0}};
      time_s1 <= {MCH_TIME_W{1'b0}};
      tvalid_err_q <= {MCH_CHAINS{1'b0}};
      time_err_q <= 1'b0;
      seen_q <= 1'b0;
      expect_lo_q <= {HalfW{1'b0}};
      expect_hi_q <= {HalfW{1'b0}};
    end else begin
      valid_s1 <= slot;
      tvalid_err_q <= {MCH_CHAINS{slot}} & cond_chain_en & ~cond_adc_valid;
      time_err_q <= valid_s1 & seen_q & ~time_match;
      if (valid_s1) begin
        seen_q <= 1'b1;
        expect_lo_q <= time_s1[HalfW-1:0] + 1'b1;
        expect_hi_q <= time_s1[MCH_TIME_W-1:HalfW] + {{(HalfW - 1) {1'b0}}, lo_wrap};
      end
      if (slot) begin
        for (c = 0; c < MCH_CHAINS; c = c + 1) begin
          data_s1[c*MCH_SAMPLE_W+:MCH_SAMPLE_W] <= present[c]
              ? cond_adc_data[c*MCH_SAMPLE_W+:MCH_SAMPLE_W] : {MCH_SAMPLE_W{1'b0}};
        end
        time_s1 <= cond_adc_time;
      end
    end
  end

  // sample time alongside the chains
  reg [Stages-1:0] valid_pipe_q;
  reg [MCH_TIME_W-1:0] time_pipe_q[0:Stages-1];

  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= {Stages{1'b0}};
      for (s = 0; s < Stages; s = s + 1) begin
        time_pipe_q[s] <= {MCH_TIME_W{1'b0}};
      end
    end else begin
      valid_pipe_q   <= {valid_pipe_q[Stages-2:0], valid_s1};
      time_pipe_q[0] <= time_s1;
      for (s = 1; s < Stages; s = s + 1) begin
        time_pipe_q[s] <= time_pipe_q[s-1];
      end
    end
  end

  // DC snapshot slot and window freeze, common to all chains
  reg dc_pend_q;
  reg [MCH_TIME_W-1:0] dc_time_q;
  reg dc_old_q;
  reg dc_freeze_q;
  reg dc_hi_above_s1;
  reg dc_hi_equal_s1;
  reg dc_lo_reached_s1;
  reg dc_checkpoint_s1;

  // We compare the slot's time at the input, in two halves, with the pending time as it will
  // stand in the slot's DC stage. The DC stage then finds the snapshot slot from a few register
  // bits, early enough for the older estimate's load to reach the accumulators' operands.
  wire dc_hit;
  wire dc_pend_next = cond_dc_snap_valid | (dc_pend_q & ~dc_hit & ~cond_dc_close);
  wire [MCH_TIME_W-1:0] dc_time_next = cond_dc_snap_valid ? cond_dc_snap_time : dc_time_q;
  wire dc_old_next = cond_dc_snap_valid ? cond_dc_snap_old : dc_old_q;

  assign dc_hit = valid_s1 & dc_pend_q & (dc_hi_above_s1 | (dc_hi_equal_s1 & dc_lo_reached_s1));
  wire dc_load = dc_hit & dc_old_q;
  wire dc_hold = dc_freeze_q | cond_dc_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_pend_q <= 1'b0;
      dc_time_q <= {MCH_TIME_W{1'b0}};
      dc_old_q <= 1'b0;
      dc_freeze_q <= 1'b0;
      dc_hi_above_s1 <= 1'b0;
      dc_hi_equal_s1 <= 1'b0;
      dc_lo_reached_s1 <= 1'b0;
      dc_checkpoint_s1 <= 1'b0;
    end else begin
      dc_pend_q <= dc_pend_next;
      dc_time_q <= dc_time_next;
      dc_old_q <= dc_old_next;
      dc_hi_above_s1 <= cond_adc_time[MCH_TIME_W-1:HalfW] > dc_time_next[MCH_TIME_W-1:HalfW];
      dc_hi_equal_s1 <= cond_adc_time[MCH_TIME_W-1:HalfW] == dc_time_next[MCH_TIME_W-1:HalfW];
      dc_lo_reached_s1 <= cond_adc_time[HalfW-1:0] >= dc_time_next[HalfW-1:0];
      dc_checkpoint_s1 <= slot & ~(|cond_adc_time[MCH_DC_CKPT_LOG2-1:0]);
      if (cond_dc_close) begin
        dc_freeze_q <= 1'b0;
      end else if (dc_hit) begin
        dc_freeze_q <= 1'b1;
      end
    end
  end

  // chains
  genvar g;
  generate
    for (g = 0; g < MCH_CHAINS; g = g + 1) begin : g_chain
      mch_cond_chain u_chain (
          .clk(clk),
          .rst_n(rst_n),
          .chain_en(cond_chain_en[g]),
          .chain_cfg(cond_cfg[g*MCH_COND_CFG_W+:MCH_COND_CFG_W]),
          .chain_hold(cond_hold[g]),
          .chain_dc_hold(dc_hold),
          .chain_dc_checkpoint(dc_checkpoint_s1),
          .chain_dc_load(dc_load),
          .chain_preset_valid(cond_preset_valid[g]),
          .chain_preset_gain(cond_preset_gain),
          .chain_in_valid(valid_s1),
          .chain_in_data(data_s1[g*MCH_SAMPLE_W+:MCH_SAMPLE_W]),
          .chain_out_data(cond_out_data[g*MCH_SAMPLE_W+:MCH_SAMPLE_W]),
          .chain_out_blank(cond_out_blank[g]),
          .chain_out_raw(cond_out_raw[g*MCH_SAMPLE_W+:MCH_SAMPLE_W]),
          .chain_out_offset(cond_out_offset[g*MCH_COND_OFFSET_W+:MCH_COND_OFFSET_W]),
          .chain_gain(cond_agc_gain[g*MCH_GAIN_W+:MCH_GAIN_W]),
          .chain_stat(cond_stat[g*MCH_COND_STAT_W+:MCH_COND_STAT_W])
      );
    end
  endgenerate

  assign cond_out_valid  = valid_pipe_q[Stages-1];
  assign cond_out_time   = time_pipe_q[Stages-1];
  assign cond_tvalid_err = tvalid_err_q;
  assign cond_time_err   = time_err_q;

endmodule
