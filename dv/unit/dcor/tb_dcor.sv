// Acquisition testbench: coarse detector, double correlator and fractional estimator in a
// row, driven with generated samples and compared beat by beat with the reference.
module tb_dcor;

  `include "mch_all.vh"
  `include "mch_cond.vh"
  `include "mch_acq.vh"

  localparam integer MAX_SAMPLES = 1 << 18;
  localparam integer MAX_MET = 1 << 18;
  localparam integer MAX_EVENTS = 128;
  localparam integer MAX_WINDOWS = 64;
  localparam integer SAMPLE_W = 136;
  localparam integer EVENT_W = 119;
  localparam integer MET_W = 184;
  localparam integer WIN_W = 616;
  localparam integer WATCHDOG = 1000000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // stimulus
  logic in_valid;
  logic [MCH_TIME_W-1:0] in_time;
  logic [MCH_CHAINS*MCH_SAMPLE_W-1:0] in_data;
  logic [MCH_CHAINS*MCH_COND_OFFSET_W-1:0] in_offset;
  logic arm_valid;
  logic [MCH_CTX_W-1:0] arm_ctx;
  logic [MCH_TIME_W-1:0] arm_open;
  logic arm_late;
  logic [MCH_ARM_LEAD_W-1:0] arm_lead;
  logic abort_valid;
  logic [MCH_CTX_W-1:0] abort_ctx;

  // record port: the detector is reader 0, the double correlator reader 1
  logic [1:0] rec_req;
  logic [2*MCH_CTX_W-1:0] rec_ctx;
  logic [1:0] rec_grant;
  logic [1:0] rec_valid;
  logic [MCH_CTX_REC_W-1:0] rec_data;
  logic [MCH_FCFG_W-1:0] dec_cfg;

  mch_tb_rec_store #(
      .READERS(2),
      .CTX_W  (MCH_CTX_W),
      .REC_W  (MCH_CTX_REC_W)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .rec_req(rec_req),
      .rec_ctx(rec_ctx),
      .rec_grant(rec_grant),
      .rec_valid(rec_valid),
      .rec_data(rec_data)
  );

  // between the units
  logic met_valid;
  logic [MCH_TIME_W-1:0] met_time;
  logic met_first;
  logic [MCH_MET_W-1:0] met_metric;
  logic [3*MCH_CPLX_W-1:0] met_lags;
  logic hold_valid;
  logic [MCH_CTX_W-1:0] hold_ctx;
  logic dec_valid;
  logic [MCH_CTX_W-1:0] dec_ctx;
  logic dec_found;
  logic [MCH_TIME_W-1:0] dec_timing;
  logic [MCH_PEAK_W-1:0] dec_peak;
  logic [3*2*MCH_LAGACC_W-1:0] dec_lags;
  logic [MCH_FLAGS_W-1:0] dec_flags;
  logic fdec_valid;
  logic [MCH_CTX_W-1:0] fdec_ctx;
  logic [MCH_STATUS_W-1:0] fdec_status;
  logic [MCH_TIME_W-1:0] fdec_timing;
  logic [MCH_PEAK_W-1:0] fdec_peak;
  logic [MCH_FRAC_W-1:0] fdec_frac;
  logic [MCH_FLAGS_W-1:0] fdec_flags;

  mch_cdet u_cdet (
      .clk(clk),
      .rst_n(rst_n),
      .cdet_in_valid(in_valid),
      .cdet_in_time(in_time),
      .cdet_in_data(in_data),
      .cdet_in_offset(in_offset),
      .cdet_arm_valid(arm_valid),
      .cdet_arm_ctx(arm_ctx),
      .cdet_arm_open(arm_open),
      .cdet_rec_req(rec_req[0]),
      .cdet_rec_ctx(rec_ctx[0+:MCH_CTX_W]),
      .cdet_rec_grant(rec_grant[0]),
      .cdet_rec_valid(rec_valid[0]),
      .cdet_rec_data(rec_data),
      .cdet_met_valid(met_valid),
      .cdet_met_time(met_time),
      .cdet_met_first(met_first),
      .cdet_met_metric(met_metric),
      .cdet_met_lags(met_lags)
  );

  mch_dcor u_dcor (
      .clk(clk),
      .rst_n(rst_n),
      .dcor_met_valid(met_valid),
      .dcor_met_time(met_time),
      .dcor_met_first(met_first),
      .dcor_met_metric(met_metric),
      .dcor_met_lags(met_lags),
      .dcor_arm_valid(arm_valid),
      .dcor_arm_ctx(arm_ctx),
      .dcor_arm_open(arm_open),
      .dcor_arm_late(arm_late),
      .dcor_arm_lead(arm_lead),
      .dcor_abort_valid(abort_valid),
      .dcor_abort_ctx(abort_ctx),
      .dcor_rec_req(rec_req[1]),
      .dcor_rec_ctx(rec_ctx[MCH_CTX_W+:MCH_CTX_W]),
      .dcor_rec_grant(rec_grant[1]),
      .dcor_rec_valid(rec_valid[1]),
      .dcor_rec_data(rec_data),
      .dcor_hold_valid(hold_valid),
      .dcor_hold_ctx(hold_ctx),
      .dcor_dec_valid(dec_valid),
      .dcor_dec_ctx(dec_ctx),
      .dcor_dec_found(dec_found),
      .dcor_dec_timing(dec_timing),
      .dcor_dec_peak(dec_peak),
      .dcor_dec_lags(dec_lags),
      .dcor_dec_flags(dec_flags),
      .dcor_dec_cfg(dec_cfg)
  );

  mch_frac u_frac (
      .clk(clk),
      .rst_n(rst_n),
      .frac_in_valid(dec_valid),
      .frac_in_ctx(dec_ctx),
      .frac_in_found(dec_found),
      .frac_in_timing(dec_timing),
      .frac_in_peak(dec_peak),
      .frac_in_lags(dec_lags),
      .frac_in_flags(dec_flags),
      .frac_in_cfg(dec_cfg),
      .frac_dec_valid(fdec_valid),
      .frac_dec_ctx(fdec_ctx),
      .frac_dec_status(fdec_status),
      .frac_dec_timing(fdec_timing),
      .frac_dec_peak(fdec_peak),
      .frac_dec_frac(fdec_frac),
      .frac_dec_flags(fdec_flags)
  );

  always #5 clk = ~clk;

  // vectors
  logic [SAMPLE_W-1:0] sample_mem[MAX_SAMPLES];
  logic [EVENT_W-1:0] event_mem[MAX_EVENTS];
  logic [MET_W-1:0] met_mem[MAX_MET];
  logic [WIN_W-1:0] win_mem[MAX_WINDOWS];
  logic [MCH_CTX_REC_W-1:0] ctx_mem[MCH_CTX_NUM];
  logic [63:0] params[8];
  string vectors;
  int errors;
  int cycle;
  int gaps;


  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("TEST FAILED at cycle %0d: %s", cycle, message);
  endtask

  // monitors
  int window_index;
  int met_pointer;
  int met_end;
  logic met_live;
  int holds;
  int dec_index;
  int fdec_index;
  int dec_count;
  int fdec_count;
  int arms;
  int resets;
  logic [63:0] last_in_time;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  always @(posedge clk) begin
    if (in_valid) last_in_time <= in_time;
  end

  // metric beats from the first beat of each window until the next arming
  always @(posedge clk) begin
    if (arm_valid || !rst_n) begin
      met_live <= 1'b0;
    end else if (rst_n && met_valid) begin
      logic [MET_W-1:0] expect_beat;
      logic [WIN_W-1:0] window_line;
      if (met_first) begin
        window_line = win_mem[window_index];
        met_pointer <= window_line[423:392] + 1;
        met_end <= window_line[423:392] + window_line[455:424];
        met_live <= 1'b1;
        expect_beat = met_mem[window_line[423:392]];
        if (window_line[455:424] == 0) fail("first beat where none is expected");
      end else begin
        expect_beat = met_mem[met_pointer];
        if (met_live) met_pointer <= met_pointer + 1;
      end
      if (met_first || (met_live && met_pointer < met_end)) begin
        if (met_time !== expect_beat[63:0])
          fail($sformatf("metric beat time %0h, expected %0h", met_time, expect_beat[63:0]));
        else if (met_metric !== expect_beat[81:64])
          fail($sformatf(
               "metric at %0h is %0h, expected %0h", met_time, met_metric, expect_beat[81:64]));
        else if (met_lags !== expect_beat[183:88])
          fail($sformatf(
               "lags at %0h are %0h, expected %0h", met_time, met_lags, expect_beat[183:88]));
      end
    end
  end

  // decisions, holds and fractional results
  always @(posedge clk) begin
    if (arm_valid) holds <= 0;
    else if (rst_n && hold_valid) holds <= holds + 1;
    if (rst_n && hold_valid) begin
      logic [WIN_W-1:0] line;
      int index;
      int hold_delay;
      index = window_index;
      line = win_mem[index];
      // last_in_time is the sample presented two cycles before this edge, one cycle before the
      // pulse, so the delay in cycles from the sample's own cycle is one more
      hold_delay = int'(last_in_time - line[615:552]) + 1;
      $display("hold %0d: %0d cycles after its sample", index, hold_delay);
      if (!gaps && hold_delay != MCH_ACQ_HOLD_LATENCY)
        fail($sformatf(
             "hold %0d samples after its position, expected %0d", hold_delay, MCH_ACQ_HOLD_LATENCY
             ));
    end
    if (rst_n && dec_valid) begin
      logic [WIN_W-1:0] line;
      int budget_end;
      int index;
      index = dec_index;
      while (index < params[3] && win_mem[index][119]) index++;
      line = win_mem[index];
      dec_count <= dec_count + 1;
      if (index >= params[3]) fail("decision without a window");
      else begin
        $display("decision %0d: found %0d timing %0h peak %0h flags %0h lags %0h", index,
                 dec_found, dec_timing, dec_peak, dec_flags, dec_lags);
        if (dec_found !== line[116]) fail("found differs");
        if (dec_found && dec_timing !== line[63:0])
          fail($sformatf("timing %0h, expected %0h", dec_timing, line[63:0]));
        if (dec_peak !== line[79:64])
          fail($sformatf("peak %0h, expected %0h", dec_peak, line[79:64]));
        if (dec_flags !== line[95:80])
          fail($sformatf("flags %0h, expected %0h", dec_flags, line[95:80]));
        if (dec_lags !== line[263:120])
          fail($sformatf("lags %0h, expected %0h", dec_lags, line[263:120]));
        if (line[118] && dec_found && (dec_timing < line[327:264] || dec_timing > line[391:328]))
          fail($sformatf(
               "timing %0h outside the CP %0h .. %0h", dec_timing, line[327:264], line[391:328]));
        if ((holds + (hold_valid ? 1 : 0)) != (line[117] ? 1 : 0))
          fail($sformatf("%0d hold pulses, expected %0d", holds + (hold_valid ? 1 : 0), line[117]));
        budget_end = int'(last_in_time - line[519:456]) + 1;
        $display("decision %0d: %0d cycles after the range end, budget %0d", index, budget_end,
                 line[551:520]);
        if (!gaps && budget_end > int'(line[551:520])) fail("decision later than the budget");
      end
      holds <= 0;
      dec_index <= index + 1;
    end
    if (rst_n && fdec_valid) begin
      logic [WIN_W-1:0] line;
      int budget_end;
      int index;
      index = fdec_index;
      while (index < params[3] && win_mem[index][119]) index++;
      line = win_mem[index];
      $display("fractional %0d: status %0d frac %0h timing %0h", index, fdec_status, fdec_frac,
               fdec_timing);
      if (fdec_status !== line[115:112]) fail("status differs");
      if (fdec_frac !== line[111:96])
        fail($sformatf("frac %0h, expected %0h", fdec_frac, line[111:96]));
      if (line[116] && fdec_timing !== line[63:0]) fail("timing not passed through");
      budget_end = int'(last_in_time - line[519:456]) + 1;
      $display("fractional %0d: %0d cycles after the range end, budget %0d", index, budget_end,
               line[551:520] + MCH_ACQ_FRAC_LATENCY);
      if (!gaps && budget_end > int'(line[551:520]) + MCH_ACQ_FRAC_LATENCY)
        fail("fractional estimate later than the budget");
      if (fdec_peak !== line[79:64] || fdec_flags !== line[95:80]) fail("peak or flags not passed");
      fdec_index <= index + 1;
      fdec_count <= fdec_count + 1;
    end
  end

  // stimulus
  initial begin
    int handle;
    int sample;
    int event_index;
    int windows;
    int expected_decisions;
    errors = 0;
    cycle = 0;
    window_index = 0;
    met_live = 1'b0;
    holds = 0;
    dec_index = 0;
    fdec_index = 0;
    dec_count = 0;
    fdec_count = 0;
    arms = 0;
    resets = 0;
    in_valid = 1'b0;
    in_time = '0;
    in_data = '0;
    in_offset = '0;
    arm_valid = 1'b0;
    arm_ctx = '0;
    arm_open = '0;
    arm_late = 1'b0;
    arm_lead = '0;
    abort_valid = 1'b0;
    abort_ctx = '0;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("TEST FAILED: no +vectors");
      $finish;
    end
    $readmemh({vectors, "/params.hex"}, params);
    $readmemh({vectors, "/samples.hex"}, sample_mem, 0, int'(params[0]) - 1);
    $readmemh({vectors, "/events.hex"}, event_mem, 0, int'(params[1]) - 1);
    $readmemh({vectors, "/met.hex"}, met_mem, 0, int'(params[2]) - 1);
    $readmemh({vectors, "/windows.hex"}, win_mem, 0, int'(params[3]) - 1);
    $readmemh({vectors, "/ctx.hex"}, ctx_mem);
    foreach (ctx_mem[i]) u_store.write_record(i, ctx_mem[i]);
    gaps = int'(params[5]);
    windows = int'(params[3]);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    event_index = 0;
    for (sample = 0; sample < params[0]; sample ++) begin
      while (event_index < params[1] && event_mem[event_index][31:0] == sample) begin
        logic [EVENT_W-1:0] ev;
        ev = event_mem[event_index];
        in_valid <= 1'b0;
        if (ev[35:32] == 1) begin
          if (arms > 0 && dec_count < arms && !win_mem[arms-1][119])
            fail("window armed before the previous decision");
          arm_valid <= 1'b1;
          arm_ctx <= MCH_CTX_W'({ev[118:116], ev[38:36]});
          arm_late <= ev[39];
          arm_open <= ev[103:40];
          arm_lead <= ev[115:104];
          window_index <= arms;
          arms++;
        end else if (ev[35:32] == 2) begin
          abort_valid <= 1'b1;
          abort_ctx   <= MCH_CTX_W'({ev[118:116], ev[38:36]});
        end
        if (ev[35:32] == 3) begin
          // reset in mid-traffic; the next event, an arming, comes in the first cycle after it
          rst_n <= 1'b0;
          repeat (3) @(posedge clk);
          rst_n <= 1'b1;
          resets++;
        end else if (ev[35:32] == 1) begin
          // The detector's arming is the cycle its record arrives, so the samples wait for it and
          // the first one comes two cycles later, as the reference expects.
          @(posedge clk);
          arm_valid <= 1'b0;
          forever begin
            @(negedge clk);
            if (rec_valid[0]) break;
            @(posedge clk);
          end
          @(posedge clk);
          @(posedge clk);
        end else begin
          @(posedge clk);
          arm_valid   <= 1'b0;
          abort_valid <= 1'b0;
          @(posedge clk);
        end
        event_index++;
      end
      if (gaps && ($urandom % 4 == 0)) begin
        in_valid <= 1'b0;
        repeat ($urandom % 3 + 1) @(posedge clk);
      end
      in_valid  <= 1'b1;
      in_time   <= params[4] + sample;
      in_data   <= sample_mem[sample][95:0];
      in_offset <= sample_mem[sample][135:96];
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (400) @(posedge clk);

    expected_decisions = 0;
    for (int w = 0; w < windows; w++) if (!win_mem[w][119]) expected_decisions++;
    if (dec_count != expected_decisions)
      fail($sformatf("%0d decisions, expected %0d", dec_count, expected_decisions));
    if (fdec_count != expected_decisions)
      fail($sformatf("%0d fractional results, expected %0d", fdec_count, expected_decisions));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
