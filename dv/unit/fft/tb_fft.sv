// FFT unit testbench: model vectors in, bit-exact compare out, with random input gaps,
// output stalls and an optional reset in mid-traffic.
module tb_fft;

  `include "mch_all.vh"

  localparam integer DATA_W = MCH_CHAINS * MCH_CPLX_W;
  localparam integer IN_W = 2 + MCH_TAG_W + DATA_W;
  localparam integer EXP_W = 2 + MCH_BIN_W + MCH_TAG_W + DATA_W;
  localparam integer MAX_BEATS = 1 << 18;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic fft_in_valid;
  logic fft_in_ready;
  logic [DATA_W-1:0] fft_in_data;
  logic fft_in_first;
  logic fft_in_last;
  logic [MCH_TAG_W-1:0] fft_in_tag;
  logic fft_out_valid;
  logic fft_out_ready;
  logic [DATA_W-1:0] fft_out_data;
  logic [MCH_BIN_W-1:0] fft_out_bin;
  logic fft_out_first;
  logic fft_out_last;
  logic [MCH_TAG_W-1:0] fft_out_tag;

  mch_fft dut (
      .clk(clk),
      .rst_n(rst_n),
      .fft_in_valid(fft_in_valid),
      .fft_in_ready(fft_in_ready),
      .fft_in_data(fft_in_data),
      .fft_in_first(fft_in_first),
      .fft_in_last(fft_in_last),
      .fft_in_tag(fft_in_tag),
      .fft_out_valid(fft_out_valid),
      .fft_out_ready(fft_out_ready),
      .fft_out_data(fft_out_data),
      .fft_out_bin(fft_out_bin),
      .fft_out_first(fft_out_first),
      .fft_out_last(fft_out_last),
      .fft_out_tag(fft_out_tag)
  );

  always #5 clk = ~clk;

  logic [IN_W-1:0] in_mem[MAX_BEATS];
  logic [EXP_W-1:0] exp_mem[MAX_BEATS];
  int in_count;
  int exp_count;
  int in_gap;
  int out_stall;
  int gapless;
  int reset_at;
  int in_index;
  int exp_index;
  int errors;
  int cycle;
  int started;
  int latency;
  int first_accept;
  int first_output;
  string vectors;

  // vectors and settings
  initial begin
    int handle;
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("TEST FAILED: no +vectors");
      $finish;
    end
    handle = $fopen({vectors, "/fft_count.txt"}, "r");
    if (handle == 0 || $fscanf(handle, "%d %d", in_count, exp_count) != 2) begin
      $display("TEST FAILED: cannot read %s/fft_count.txt", vectors);
      $finish;
    end
    $fclose(handle);
    $readmemh({vectors, "/fft_in.hex"}, in_mem, 0, in_count - 1);
    $readmemh({vectors, "/fft_exp.hex"}, exp_mem, 0, exp_count - 1);
    if (!$value$plusargs("in_gap=%d", in_gap)) in_gap = 0;
    if (!$value$plusargs("out_stall=%d", out_stall)) out_stall = 0;
    if (!$value$plusargs("gapless=%d", gapless)) gapless = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("latency=%d", latency)) latency = 0;
    first_accept = -1;
    first_output = -1;
    $display("tb_fft: %0d input beats, %0d output beats, gap %0d%%, stall %0d%%, reset at %0d",
             in_count, exp_count, in_gap, out_stall, reset_at);
  end

  // reset, first at time zero and optionally once more in mid-traffic
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 4) rst_n <= 1'b1;
    if (reset_at != 0 && cycle == reset_at) begin
      rst_n <= 1'b0;
      $display("tb_fft: reset at cycle %0d after %0d input and %0d output beats", cycle, in_index,
               exp_index);
    end
    if (reset_at != 0 && cycle == reset_at + 3) rst_n <= 1'b1;
  end

  initial begin
    cycle = 0;
    #1 rst_n = 1'b0;
  end

  // reset behaviour: no transfer is offered or accepted while in reset
  always @(posedge clk) begin
    if (!rst_n && (fft_in_ready || fft_out_valid)) begin
      $display("TEST FAILED: ready or valid high in reset at cycle %0d", cycle);
      errors++;
    end
  end

  // source: holds a beat until it is taken; gaps only between beats
  always @(posedge clk) begin
    if (!rst_n) begin
      fft_in_valid <= 1'b0;
      in_index <= 0;
    end else begin
      if (fft_in_valid && fft_in_ready) begin
        in_index <= in_index + 1;
      end
      if (!fft_in_valid || fft_in_ready) begin
        int next;
        next = (fft_in_valid && fft_in_ready) ? in_index + 1 : in_index;
        if (next < in_count && $urandom_range(99) >= in_gap) begin
          fft_in_valid <= 1'b1;
          {fft_in_last, fft_in_first, fft_in_tag, fft_in_data} <= in_mem[next];
        end else begin
          fft_in_valid <= 1'b0;
        end
      end
    end
  end

  // sink
  always @(posedge clk) begin
    fft_out_ready <= ($urandom_range(99) >= out_stall);
  end

  // latency of the first beat, when the pipeline never holds
  always @(posedge clk) begin
    if (rst_n && fft_in_valid && fft_in_ready && first_accept < 0) first_accept <= cycle;
    if (rst_n && fft_out_valid && first_output < 0) begin
      first_output <= cycle;
      $display("tb_fft: first output %0d cycles after the first input", cycle - first_accept);
      if (latency != 0 && cycle - first_accept != latency) begin
        $display("TEST FAILED: latency %0d, expected %0d", cycle - first_accept, latency);
        errors++;
      end
    end
  end

  // scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      exp_index <= 0;
      started   <= 0;
    end else begin
      if (fft_out_valid && fft_out_ready) begin
        if (exp_index >= exp_count) begin
          if (errors < 10) $display("TEST FAILED: extra output beat at cycle %0d", cycle);
          errors++;
        end else if ({fft_out_last, fft_out_first, fft_out_bin, fft_out_tag, fft_out_data} !==
                     exp_mem[exp_index]) begin
          if (errors < 10) begin
            $display("TEST FAILED: beat %0d at cycle %0d: got last %0b first %0b bin %0d tag %h",
                     exp_index, cycle, fft_out_last, fft_out_first, fft_out_bin, fft_out_tag);
            $display("  data %h", fft_out_data);
            $display("  expected %h", exp_mem[exp_index]);
          end
          errors++;
        end
        exp_index <= exp_index + 1;
        started   <= 1;
      end
      if (gapless != 0 && started != 0 && exp_index < exp_count && !fft_out_valid) begin
        if (errors < 10) $display("TEST FAILED: output gap before beat %0d", exp_index);
        errors++;
      end
      if (gapless != 0 && fft_in_valid && !fft_in_ready && !dut.pad_q) begin
        if (errors < 10) $display("TEST FAILED: input held at cycle %0d", cycle);
        errors++;
      end
    end
  end

  // end of test and watchdog
  always @(posedge clk) begin
    if (rst_n && exp_index == exp_count && in_index == in_count) begin
      repeat (200) @(posedge clk);
      if (fft_out_valid) begin
        $display("TEST FAILED: output still valid after the last beat");
        errors++;
      end
      if (errors == 0) begin
        $display("TEST PASSED (%0d beats compared)", exp_count);
      end else begin
        $display("TEST FAILED: %0d mismatches", errors);
      end
      $finish;
    end
    if (cycle > 20 * exp_count + 20000) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d of %0d beats out", cycle, exp_index,
               exp_count);
      $finish;
    end
  end

  initial errors = 0;

endmodule
