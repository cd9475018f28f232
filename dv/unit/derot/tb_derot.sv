// Derotator testbench: beats and their frequency steps from vector files, every output beat compared with
// the reference model's, under random input gaps and output backpressure.
module tb_derot;

  `include "mch_all.vh"

  localparam integer DataW = MCH_CHAINS * MCH_SAMPLE_W;
  localparam integer OutW = MCH_CHAINS * MCH_CPLX_W;

  reg clk = 1'b0;
  always #1 clk = ~clk;
  reg rst_n = 1'b0;

  reg in_valid = 1'b0;
  wire in_ready;
  reg [DataW-1:0] in_data = 0;
  reg [MCH_REL_W-1:0] in_rel = 0;
  reg in_first = 1'b0;
  reg in_last = 1'b0;
  reg [MCH_TAG_W-1:0] in_tag = 0;
  reg [MCH_PHASE_W-1:0] in_freq = 0;
  reg job_valid = 1'b0;
  reg [MCH_CTX_W-1:0] job_ctx = 0;
  reg [MCH_PHASE_W-1:0] job_doppler = 0;
  reg [MCH_RAMP_W-1:0] job_ramp = 0;
  reg [MCH_NLOG2_W-1:0] job_nlog2 = 0;
  reg [MCH_FRAC_W-1:0] job_frac = 0;
  wire out_valid;
  reg out_ready = 1'b0;
  wire [OutW-1:0] out_data;
  wire out_first;
  wire out_last;
  wire [MCH_TAG_W-1:0] out_tag;

  mch_derot dut (
      .clk(clk),
      .rst_n(rst_n),
      .derot_in_valid(in_valid),
      .derot_in_ready(in_ready),
      .derot_in_data(in_data),
      .derot_in_rel(in_rel),
      .derot_in_first(in_first),
      .derot_in_last(in_last),
      .derot_in_tag(in_tag),
      .derot_in_freq(in_freq),
      .derot_job_valid(job_valid),
      .derot_job_ctx(job_ctx),
      .derot_job_doppler(job_doppler),
      .derot_job_ramp(job_ramp),
      .derot_job_nlog2(job_nlog2),
      .derot_job_frac(job_frac),
      .derot_out_valid(out_valid),
      .derot_out_ready(out_ready),
      .derot_out_data(out_data),
      .derot_out_first(out_first),
      .derot_out_last(out_last),
      .derot_out_tag(out_tag)
  );

  string dir;
  integer in_percent = 85;
  integer out_percent = 75;
  integer full_rate = 0;
  integer stalls = 0;
  integer errors = 0;
  integer beats_in = 0;
  integer beats_out = 0;
  integer expect_file;
  reg input_done = 1'b0;

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors < 20) $display("TEST FAILED: %s (t=%0t)", what, $time);
  endtask

  // context table, and the first beat and context of every burst in the beat file
  reg [MCH_CTX_REC_W-1:0] ctx_table[MCH_CTX_NUM];
  integer burst_start[$];
  integer burst_ctx[$];

  initial begin : load
    integer file;
    integer ctx;
    integer nlog2;
    reg [31:0] doppler;
    reg [31:0] ramp;
    reg [15:0] frac;
    reg [MCH_CTX_REC_W-1:0] rec;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    void'($value$plusargs("in_percent=%d", in_percent));
    void'($value$plusargs("out_percent=%d", out_percent));
    void'($value$plusargs("full_rate=%d", full_rate));
    file = $fopen({dir, "/ctx.txt"}, "r");
    if (file == 0) begin
      $display("TEST FAILED: no vectors in %s", dir);
      $finish;
    end
    for (ctx = 0; ctx < MCH_CTX_NUM; ctx = ctx + 1) begin
      if ($fscanf(file, "%h %h %h %h", nlog2, doppler, ramp, frac) != 4) fail("context file");
      rec = {(MCH_CTX_REC_W / 32 + 1) {$urandom}};
      rec[MCH_CTX_DESC_LSB+MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W] = nlog2[MCH_NLOG2_W-1:0];
      rec[MCH_CTX_DESC_LSB+MCH_DESC_DOPPLER_LSB+:32] = doppler;
      rec[MCH_CTX_DESC_LSB+MCH_DESC_RAMP_LSB+:32] = ramp;
      rec[MCH_BIND_FRAC_LSB+:MCH_FRAC_W] = frac;
      ctx_table[ctx] = rec;
    end
    $fclose(file);
    expect_file = $fopen({dir, "/expect.txt"}, "r");
    scan_bursts();
  end

  task automatic scan_bursts;
    integer file;
    integer beat;
    string kind;
    reg [31:0] rel;
    integer first;
    integer last;
    reg [MCH_TAG_W-1:0] tag;
    reg [DataW-1:0] data;
    reg [31:0] freq;
    beat = 0;
    file = $fopen({dir, "/beats.txt"}, "r");
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      if (kind == "B") begin
        if ($fscanf(file, "%h %d %d %h %h %h", rel, first, last, tag, data, freq) != 6)
          fail("beat line");
        if (first != 0 && tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_SHORT) begin
          burst_start.push_back(beat);
          burst_ctx.push_back(tag[MCH_TAG_CTX_LSB+:MCH_CTX_W]);
        end
        beat = beat + 1;
      end
    end
    $fclose(file);
  endtask

  // Job handshakes: each burst's job comes up to eight beats before the previous burst's end, as
  // the burst buffer's read queue allows, or late, after a random wait with the input idle. At
  // full rate it always comes a few beats early. The job port carries noise between handshakes.
  initial begin : jobs
    integer lead;
    integer wait_cycles;
    reg [MCH_CTX_REC_W-1:0] rec;
    wait (rst_n);
    @(negedge clk);
    while (burst_start.size() > 0) begin
      lead = (full_rate != 0) ? $urandom_range(8, 2) : $urandom_range(8, 0);
      wait_cycles = (full_rate != 0 || lead != 0) ? 0 : $urandom_range(20);
      while (beats_in < burst_start[0] - lead) begin
        job_valid = 1'b0;
        {job_ctx, job_doppler, job_ramp, job_nlog2, job_frac} = {$urandom, $urandom, $urandom};
        @(negedge clk);
      end
      repeat (wait_cycles) @(negedge clk);
      rec = ctx_table[burst_ctx[0]];
      job_valid = 1'b1;
      job_ctx = burst_ctx[0];
      job_doppler = rec[MCH_CTX_DESC_LSB+MCH_DESC_DOPPLER_LSB+:MCH_PHASE_W];
      job_ramp = rec[MCH_CTX_DESC_LSB+MCH_DESC_RAMP_LSB+:MCH_RAMP_W];
      job_nlog2 = rec[MCH_CTX_DESC_LSB+MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W];
      job_frac = rec[MCH_BIND_FRAC_LSB+:MCH_FRAC_W];
      void'(burst_start.pop_front());
      void'(burst_ctx.pop_front());
      @(negedge clk);
    end
    job_valid = 1'b0;
  end

  // beats, driven at the falling edge so that every handshake is decided by values that are
  // stable at the next rising edge, where the handshake is read
  initial begin : drive
    integer file;
    integer code;
    string kind;
    reg [31:0] rel;
    integer first;
    integer last;
    reg [MCH_TAG_W-1:0] tag;
    reg [DataW-1:0] data;
    reg [31:0] freq;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    // the first job's handshake comes one cycle before the first beat at the earliest
    repeat (2) @(negedge clk);
    file = $fopen({dir, "/beats.txt"}, "r");
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      if (kind == "B") begin
        code = $fscanf(file, "%h %d %d %h %h %h", rel, first, last, tag, data, freq);
        if (code != 6) fail("beat line");
        while ($urandom_range(
            99
        ) >= in_percent) begin
          in_valid = 1'b0;
          in_freq  = $urandom;
          @(negedge clk);
        end
        in_valid = 1'b1;
        in_rel   = rel;
        in_first = first[0];
        in_last  = last[0];
        in_tag   = tag;
        in_data  = data;
        in_freq  = freq;
        // the first beat of a burst makes in_ready depend on the beat, so it is read at the edge
        @(posedge clk);
        while (!in_ready) @(posedge clk);
        @(negedge clk);
        beats_in = beats_in + 1;
      end else begin
        in_valid = 1'b0;
        repeat (9) @(negedge clk);
      end
    end
    in_valid = 1'b0;
    @(negedge clk);
    $fclose(file);
    input_done = 1'b1;
  end

  // output check
  always @(posedge clk) begin : check
    reg [OutW-1:0] word;
    integer first;
    integer last;
    reg [MCH_TAG_W-1:0] tag;
    out_ready <= rst_n && ($urandom_range(99) < out_percent);
    if (rst_n && in_valid && !in_ready) stalls = stalls + 1;
    if (rst_n && out_valid && out_ready) begin
      if ($fscanf(expect_file, "%h %d %d %h", word, first, last, tag) != 4) begin
        fail("more output beats than expected");
      end else begin
        if (out_data !== word)
          fail($sformatf("beat %0d data %h, expected %h", beats_out, out_data, word));
        if (out_first !== first[0] || out_last !== last[0])
          fail($sformatf("beat %0d first/last", beats_out));
        if (out_tag !== tag)
          fail($sformatf("beat %0d tag %h, expected %h", beats_out, out_tag, tag));
      end
      beats_out = beats_out + 1;
    end
  end

  initial begin : finish
    wait (input_done);
    while (beats_out < beats_in) @(posedge clk);
    repeat (40) @(posedge clk);
    if (out_valid) fail("extra output beat");
    if (full_rate != 0 && stalls != 0) fail($sformatf("%0d input stalls at full rate", stalls));
    $display("derot: %0d beats in, %0d out", beats_in, beats_out);
    if (errors == 0 && beats_out > 0 && beats_out == beats_in) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    #2000000;
    $display("TEST FAILED: watchdog after %0d beats", beats_out);
    $finish;
  end

endmodule
