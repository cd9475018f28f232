// Conditioner testbench: replays per-cycle stimulus and compares every output, cycle by cycle,
// with the values that the conditioner document gives, then checks the meter snapshots.
module tb_cond;

  `include "mch_all.vh"
  `include "mch_cond.vh"

  localparam integer DataW = MCH_CHAINS * MCH_SAMPLE_W;
  localparam integer OffsetW = MCH_CHAINS * MCH_COND_OFFSET_W;

  reg clk = 1'b0;
  always #1 clk = ~clk;
  reg rst_n = 1'b0;

  reg [DataW-1:0] adc_data = 0;
  reg [MCH_CHAINS-1:0] adc_valid = 0;
  reg [MCH_TIME_W-1:0] adc_time = 0;
  reg [MCH_CHAINS-1:0] chain_en = 4'b1011;
  reg [MCH_CHAINS*MCH_COND_CFG_W-1:0] cfg = 0;
  reg [MCH_CHAINS-1:0] hold = 0;
  reg [MCH_CHAINS-1:0] preset_valid = 0;
  reg [MCH_GAIN_W-1:0] preset_gain = 0;
  reg dc_snap_valid = 1'b0;
  reg dc_snap_old = 1'b0;
  reg [MCH_TIME_W-1:0] dc_snap_time = 0;
  reg dc_close = 1'b0;
  reg dc_hold = 1'b0;
  wire [MCH_CHAINS*MCH_GAIN_W-1:0] gain;
  wire out_valid;
  wire [MCH_TIME_W-1:0] out_time;
  wire [DataW-1:0] out_data;
  wire [MCH_CHAINS-1:0] out_blank;
  wire [DataW-1:0] out_raw;
  wire [OffsetW-1:0] out_offset;
  wire [MCH_CHAINS-1:0] tvalid_err;
  wire time_err;
  wire [MCH_CHAINS*MCH_COND_STAT_W-1:0] stat;

  mch_cond dut (
      .clk(clk),
      .rst_n(rst_n),
      .cond_adc_data(adc_data),
      .cond_adc_valid(adc_valid),
      .cond_adc_time(adc_time),
      .cond_chain_en(chain_en),
      .cond_cfg(cfg),
      .cond_hold(hold),
      .cond_preset_valid(preset_valid),
      .cond_preset_gain(preset_gain),
      .cond_dc_snap_valid(dc_snap_valid),
      .cond_dc_snap_time(dc_snap_time),
      .cond_dc_snap_old(dc_snap_old),
      .cond_dc_close(dc_close),
      .cond_dc_hold(dc_hold),
      .cond_agc_gain(gain),
      .cond_out_valid(out_valid),
      .cond_out_time(out_time),
      .cond_out_data(out_data),
      .cond_out_blank(out_blank),
      .cond_out_raw(out_raw),
      .cond_out_offset(out_offset),
      .cond_tvalid_err(tvalid_err),
      .cond_time_err(time_err),
      .cond_stat(stat)
  );

  string  dir;
  integer errors = 0;
  integer cycles = 0;
  integer slots = 0;
  integer blanked = 0;
  integer steps = 0;
  integer moves = 0;

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors < 20) $display("TEST FAILED: %s (cycle %0d)", what, cycles);
  endtask

  // meter snapshots seen on the read-only words, per chain
  reg [127:0] seen[MCH_CHAINS][$];

  task automatic watch_meter();
    integer c;
    reg [127:0] words;
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin
      words = stat[c*MCH_COND_STAT_W+32+:128];
      if (words != 128'd0 && (seen[c].size() == 0 || seen[c][$] != words)) seen[c].push_back(words);
    end
  endtask

  initial begin : run
    integer file;
    integer c;
    integer w;
    reg [31:0] word;
    reg [3:0] valid;
    reg [DataW-1:0] data;
    reg [63:0] sample_time;
    reg [3:0] hold_in;
    reg [3:0] preset_in;
    reg [7:0] preset_word;
    reg [7:0] manual;
    reg [3:0] snap_in;
    reg [63:0] snap_time_in;
    reg [3:0] close_in;
    reg [7:0] dc_en_in;
    reg [3:0] dc_hold_in;
    reg [3:0] dc_en_base;
    integer exp_valid;
    reg [63:0] exp_time;
    reg [DataW-1:0] exp_data;
    reg [3:0] exp_blank;
    reg [DataW-1:0] exp_raw;
    reg [OffsetW-1:0] exp_offset;
    reg [OffsetW-1:0] last_offset;
    reg [31:0] exp_gain;
    reg [3:0] exp_terr;
    integer exp_time_err;
    reg [31:0] last_gain;
    integer chain;
    reg [31:0] pwr;
    reg [31:0] i2;
    reg [31:0] q2;
    reg [31:0] iq;
    integer snaps[MCH_CHAINS];
    reg [127:0] last_snap[MCH_CHAINS];

    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    file = $fopen({dir, "/cfg.txt"}, "r");
    if (file == 0) begin
      $display("TEST FAILED: no vectors in %s", dir);
      $finish;
    end
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin
      for (w = 0; w < MCH_COND_WORDS; w = w + 1) begin
        if ($fscanf(file, "%h", word) != 1) fail("configuration file");
        cfg[c*MCH_COND_CFG_W+w*32+:32] = word;
      end
    end
    $fclose(file);
    for (c = 0; c < MCH_CHAINS; c = c + 1)
      dc_en_base[c] = cfg[c*MCH_COND_CFG_W+MCH_COND_CTRL*32+MCH_COND_CTRL_DC_EN];

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    last_gain = gain;
    last_offset = 0;
    file = $fopen({dir, "/cycles.txt"}, "r");
    while ($fscanf(
        file,
        "%h %h %h %h %h %h %h %h %h %h %h %h %d %h %h %h %h %h %d %h %h",
        valid,
        data,
        sample_time,
        hold_in,
        preset_in,
        preset_word,
        manual,
        snap_in,
        snap_time_in,
        close_in,
        dc_en_in,
        dc_hold_in,
        exp_valid,
        exp_time,
        exp_data,
        exp_blank,
        exp_gain,
        exp_terr,
        exp_time_err,
        exp_raw,
        exp_offset
    ) == 21) begin
      @(negedge clk);

      // outputs of this cycle
      if (out_valid !== exp_valid[0])
        fail($sformatf("valid %b, expected %0d", out_valid, exp_valid));
      if (exp_valid != 0) begin
        slots = slots + 1;
        if (out_time !== exp_time) fail($sformatf("time %h, expected %h", out_time, exp_time));
        if (out_data !== exp_data) fail($sformatf("data %h, expected %h", out_data, exp_data));
        if (out_blank !== exp_blank) fail($sformatf("blank %b, expected %b", out_blank, exp_blank));
        if (exp_blank != 0) blanked = blanked + 1;
        if (out_raw !== exp_raw) fail($sformatf("raw %h, expected %h", out_raw, exp_raw));
        if (out_offset !== exp_offset)
          fail($sformatf("offset %h, expected %h", out_offset, exp_offset));
        if (exp_offset != last_offset) moves = moves + 1;
        last_offset = exp_offset;
      end
      if (gain !== exp_gain) fail($sformatf("gain %h, expected %h", gain, exp_gain));
      if (gain != last_gain) steps = steps + 1;
      last_gain = gain;
      if (tvalid_err !== exp_terr)
        fail($sformatf("tvalid error %b, expected %b", tvalid_err, exp_terr));
      if (time_err !== exp_time_err[0]) fail("time error pulse");
      watch_meter();

      // inputs of this cycle
      adc_valid = valid;
      adc_data = data;
      adc_time = sample_time;
      hold = hold_in;
      preset_valid = preset_in;
      preset_gain = preset_word;
      cfg[3*MCH_COND_CFG_W+MCH_COND_CTRL_GAIN_LSB+:MCH_GAIN_W] = manual;
      dc_snap_valid = snap_in[0];
      dc_snap_old = snap_in[1];
      dc_snap_time = snap_time_in;
      dc_close = close_in[0];
      dc_hold = dc_hold_in[0];
      // DC_EN per chain, and chains disabled by the column's high nibble
      for (c = 0; c < MCH_CHAINS; c = c + 1)
        cfg[c*MCH_COND_CFG_W+MCH_COND_CTRL*32+MCH_COND_CTRL_DC_EN] = dc_en_base[c] & dc_en_in[c];
      chain_en = 4'b1011 & ~dc_en_in[7:4];
      cycles = cycles + 1;
    end
    $fclose(file);
    repeat (8) begin
      @(negedge clk);
      watch_meter();
    end

    // meter snapshots: every one the document gives, in order (the last may still be on its way)
    for (c = 0; c < MCH_CHAINS; c = c + 1) snaps[c] = 0;
    file = $fopen({dir, "/meter.txt"}, "r");
    while ($fscanf(
        file, "%d %h %h %h %h", chain, pwr, i2, q2, iq
    ) == 5) begin
      // a zero snapshot, or one equal to the last, leaves the words unchanged; the last
      // snapshot may still be on its way when the stimulus ends
      if ({iq, q2, i2, pwr} != 128'd0 && (snaps[chain] == 0 || last_snap[chain] != {iq, q2, i2, pwr}))
      begin
        last_snap[chain] = {iq, q2, i2, pwr};
        if (snaps[chain] < seen[chain].size()) begin
          if (seen[chain][snaps[chain]] !== {iq, q2, i2, pwr})
            fail($sformatf("meter snapshot %0d of chain %0d", snaps[chain], chain));
        end else if (snaps[chain] > seen[chain].size()) begin
          fail($sformatf("meter snapshot %0d of chain %0d missing", snaps[chain], chain));
        end
        snaps[chain] = snaps[chain] + 1;
      end
    end
    $fclose(file);

    $display("cond: %0d cycles, %0d slots, %0d blanked, %0d gain changes, %0d offset moves",
             cycles, slots, blanked, steps, moves);
    if (errors == 0 && slots > 0 && steps > 0 && blanked > 0 && moves > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    #1000000;
    $display("TEST FAILED: watchdog at cycle %0d", cycles);
    $finish;
  end

endmodule
