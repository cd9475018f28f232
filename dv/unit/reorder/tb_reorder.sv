// Reorder buffer testbench: random bursts of preambles and data symbols in bit-reversed
// order, g and release strobes, random input gaps and output stalls. The scoreboard
// keeps each data symbol in natural order and expects bin k to carry bin (k + 4g) mod N.
module tb_reorder;

  `include "mch_all.vh"

  localparam integer DATA_W = MCH_CHAINS * MCH_CPLX_W;
  localparam integer BEAT_W = 2 + MCH_BIN_W + MCH_TAG_W + DATA_W;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic in_valid;
  logic other_ready;
  logic reo_in_take;
  logic reo_in_ready;
  logic [DATA_W-1:0] reo_in_data;
  logic [MCH_BIN_W-1:0] reo_in_bin;
  logic reo_in_first;
  logic reo_in_last;
  logic [MCH_TAG_W-1:0] reo_in_tag;
  logic reo_g_valid;
  logic [MCH_CTX_W-1:0] reo_g_ctx;
  logic [MCH_G_W-1:0] reo_g;
  logic reo_go_valid;
  logic [MCH_CTX_W-1:0] reo_go_ctx;
  logic [MCH_CTX_W-1:0] reo_ctx_id;
  logic reo_out_valid;
  logic reo_out_ready;
  logic [DATA_W-1:0] reo_out_data;
  logic [MCH_BIN_W-1:0] reo_out_bin;
  logic reo_out_first;
  logic reo_out_last;
  logic [MCH_TAG_W-1:0] reo_out_tag;

  assign reo_in_take = in_valid & reo_in_ready & other_ready;

  mch_reorder dut (
      .clk(clk),
      .rst_n(rst_n),
      .reo_in_take(reo_in_take),
      .reo_in_ready(reo_in_ready),
      .reo_in_data(reo_in_data),
      .reo_in_bin(reo_in_bin),
      .reo_in_first(reo_in_first),
      .reo_in_last(reo_in_last),
      .reo_in_tag(reo_in_tag),
      .reo_g_valid(reo_g_valid),
      .reo_g_ctx(reo_g_ctx),
      .reo_g(reo_g),
      .reo_go_valid(reo_go_valid),
      .reo_go_ctx(reo_go_ctx),
      .reo_ctx_id(reo_ctx_id),
      .reo_ctx_rec({MCH_CTX_REC_W{1'b0}}),
      .reo_out_valid(reo_out_valid),
      .reo_out_ready(reo_out_ready),
      .reo_out_data(reo_out_data),
      .reo_out_bin(reo_out_bin),
      .reo_out_first(reo_out_first),
      .reo_out_last(reo_out_last),
      .reo_out_tag(reo_out_tag)
  );

  always #5 clk = ~clk;

  int bursts;
  int in_gap;
  int out_stall;
  int other_stall;
  int go_delay;
  int min_nlog2;
  int max_nlog2;
  int cycle;
  int errors;
  int compared;
  int held_cycles;
  logic took;
  int terminators;
  int expect_hold;
  int gapless;
  int reset_at;
  int budget;
  int sink_pause;
  bit in_symbol;
  bit stimulus_done;
  logic [BEAT_W-1:0] expected[$];
  int burst_of_beat[$];
  int outstanding[MCH_CTX_NUM];

  // g and release strobes scheduled by the stimulus
  typedef struct {
    int due;
    bit is_go;
    logic [MCH_CTX_W-1:0] ctx;
    logic [MCH_G_W-1:0] g;
  } strobe_t;
  strobe_t strobes[$];

  function automatic [MCH_BIN_W-1:0] reverse_bits(input int value, input int bits);
    reverse_bits = '0;
    for (int i = 0; i < bits; i++) reverse_bits[bits-1-i] = value[i];
  endfunction

  function automatic [MCH_TAG_W-1:0] make_tag(input int ctx, input logic [1:0] kind,
                                              input int symbol, input bit last, input bit bad,
                                              input int nlog2);
    logic [MCH_TAG_W-1:0] tag;
    tag = {$urandom, $urandom};
    tag[MCH_TAG_CTX_LSB+:MCH_CTX_W] = ctx[MCH_CTX_W-1:0];
    tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] = kind;
    tag[MCH_TAG_SYM_LSB+:MCH_SYM_W] = symbol[MCH_SYM_W-1:0];
    tag[MCH_TAG_LAST_BIT] = last;
    tag[MCH_TAG_BAD_BIT] = bad;
    tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W] = nlog2[MCH_NLOG2_W-1:0];
    return tag;
  endfunction

  function automatic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int i = 0; i < DATA_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  // one window through the input handshake, bins in bit-reversed order. The driver
  // works on falling edges and learns of a transfer from the flag sampled on the
  // rising edge, so it does not depend on the order of processes at that edge.
  task automatic send_symbol(input logic [MCH_TAG_W-1:0] tag, input int nlog2,
                             ref logic [DATA_W-1:0] natural[]);
    int n = 1 << nlog2;
    for (int p = 0; p < n; p++) begin
      while ($urandom_range(
          99
      ) < in_gap) begin
        in_valid = 1'b0;
        @(negedge clk);
      end
      in_valid = 1'b1;
      reo_in_bin = reverse_bits(p, nlog2);
      reo_in_data = natural[reverse_bits(p, nlog2)];
      reo_in_first = (p == 0);
      reo_in_last = (p == n - 1);
      reo_in_tag = tag;
      @(negedge clk);
      while (!took) @(negedge clk);
    end
    in_valid = 1'b0;
  endtask

  // bursts of SHORT, FULL, data symbols, sometimes ended by a bad window
  task automatic run_bursts(input int first, input int count);
    logic [DATA_W-1:0] natural[];
    for (int b = first; b < first + count; b++) begin
      automatic int ctx = b % MCH_CTX_NUM;
      automatic int nlog2 = $urandom_range(max_nlog2, min_nlog2);
      automatic int n = 1 << nlog2;
      automatic int g = $urandom_range(18) - 9;
      automatic int ndata = (budget != 0) ? 8 : $urandom_range(5, 1);
      automatic bit bad_end = (budget == 0) && ($urandom_range(9) == 0);
      int due;
      natural = new[n];

      // a slot is reused only after its previous burst has left
      while (outstanding[ctx] != 0) @(posedge clk);

      for (int k = 0; k < 2; k++) begin
        for (int i = 0; i < n; i++) natural[i] = random_data();
        send_symbol(make_tag(ctx, k == 0 ? MCH_KIND_SHORT : MCH_KIND_FULL, k, 0, 0, nlog2), nlog2,
                    natural);
      end

      // In the budget run g comes 32 cycles after the full-band preamble and the
      // release one channel pass (N/2 + 256) later.
      due = cycle + ((budget != 0) ? 32 : $urandom_range(40));
      strobes.push_back('{due, 1'b0, ctx[MCH_CTX_W-1:0], g[MCH_G_W-1:0]});
      strobes.push_back('{due + ((budget != 0) ? n / 2 + 256 : 1 + $urandom_range(go_delay)), 1'b1,
                        ctx[MCH_CTX_W-1:0], '0});

      for (int j = 0; j < ndata + bad_end; j++) begin
        automatic bit bad = bad_end && (j == ndata);
        automatic bit last = (j == ndata + bad_end - 1);
        automatic logic [MCH_TAG_W-1:0] tag = make_tag(ctx, MCH_KIND_DATA, j, last, bad, nlog2);
        for (int i = 0; i < n; i++) natural[i] = random_data();
        if (bad) begin
          automatic logic [MCH_TAG_W-1:0] out_tag = tag;
          out_tag[MCH_TAG_LAST_BIT] = 1'b1;
          expected.push_back({1'b1, 1'b1, {MCH_BIN_W{1'b0}}, out_tag, {DATA_W{1'b0}}});
          burst_of_beat.push_back(ctx);
          outstanding[ctx]++;
        end else begin
          for (int k = 0; k < n; k++) begin
            automatic int address = (k + 4 * g) & (n - 1);
            expected.push_back({k == n - 1, k == 0, k[MCH_BIN_W-1:0], tag, natural[address]});
            burst_of_beat.push_back(ctx);
            outstanding[ctx]++;
          end
        end
        send_symbol(tag, nlog2, natural);
      end
    end
  endtask

  // stimulus, optionally cut by a reset in mid-traffic and started again
  initial begin
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 20;
    if (!$value$plusargs("in_gap=%d", in_gap)) in_gap = 0;
    if (!$value$plusargs("out_stall=%d", out_stall)) out_stall = 0;
    if (!$value$plusargs("other_stall=%d", other_stall)) other_stall = 0;
    if (!$value$plusargs("go_delay=%d", go_delay)) go_delay = 300;
    if (!$value$plusargs("min_nlog2=%d", min_nlog2)) min_nlog2 = 8;
    if (!$value$plusargs("max_nlog2=%d", max_nlog2)) max_nlog2 = 12;
    if (!$value$plusargs("expect_hold=%d", expect_hold)) expect_hold = 0;
    if (!$value$plusargs("gapless=%d", gapless)) gapless = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("budget=%d", budget)) budget = 0;
    $display("tb_reorder: %0d bursts, gap %0d%%, stall %0d%%, other %0d%%, go delay %0d", bursts,
             in_gap, out_stall, other_stall, go_delay);
    in_valid = 1'b0;
    stimulus_done = 1'b0;
    for (int c = 0; c < MCH_CTX_NUM; c++) outstanding[c] = 0;
    wait (cycle > 5);
    @(negedge clk);
    if (reset_at == 0) begin
      run_bursts(0, bursts);
    end else begin
      fork
        run_bursts(0, bursts);
        wait (rst_n === 1'b0);
      join_any
      disable fork;
      $display("tb_reorder: reset at cycle %0d after %0d beats compared", cycle, compared);
      in_valid = 1'b0;
      expected.delete();
      burst_of_beat.delete();
      strobes.delete();
      for (int c = 0; c < MCH_CTX_NUM; c++) outstanding[c] = 0;
      wait (rst_n === 1'b1);
      @(negedge clk);
      run_bursts(bursts, bursts);
    end
    stimulus_done = 1'b1;
  end

  // strobes fire when due, one per cycle
  always @(posedge clk) begin
    reo_g_valid  <= 1'b0;
    reo_go_valid <= 1'b0;
    if (strobes.size() != 0) begin
      automatic int pick = -1;
      for (int i = 0; i < strobes.size(); i++) begin
        if (pick < 0 && strobes[i].due <= cycle) pick = i;
      end
      if (pick >= 0) begin
        if (strobes[pick].is_go) begin
          reo_go_valid <= 1'b1;
          reo_go_ctx   <= strobes[pick].ctx;
        end else begin
          reo_g_valid <= 1'b1;
          reo_g_ctx <= strobes[pick].ctx;
          reo_g <= strobes[pick].g;
        end
        strobes.delete(pick);
      end
    end
  end

  // other consumers and the sink
  always @(posedge clk) begin
    took <= reo_in_take;
    other_ready <= ($urandom_range(99) >= other_stall);
    // the budget run's sink takes N + 8 cycles per symbol
    if (budget != 0) begin
      if (reo_out_valid && reo_out_ready && reo_out_last) sink_pause <= 8;
      else if (sink_pause != 0) sink_pause <= sink_pause - 1;
      reo_out_ready <= !(reo_out_valid && reo_out_ready && reo_out_last) && sink_pause <= 1;
    end else begin
      reo_out_ready <= ($urandom_range(99) >= out_stall);
    end
  end

  // reset and cycle count
  initial begin
    cycle = 0;
    sink_pause = 0;
    held_cycles = 0;
    terminators = 0;
    errors = 0;
    compared = 0;
    #1 rst_n = 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && in_valid && !reo_in_ready) held_cycles <= held_cycles + 1;
    if (cycle == 4) rst_n <= 1'b1;
    if (reset_at != 0 && cycle == reset_at) rst_n <= 1'b0;
    if (reset_at != 0 && cycle == reset_at + 3) rst_n <= 1'b1;
  end

  // scoreboard; with an always-ready sink a symbol must leave in consecutive cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      in_symbol <= 1'b0;
    end else if (reo_out_valid && reo_out_ready) begin
      in_symbol <= !reo_out_last;
    end else if (gapless != 0 && in_symbol) begin
      if (errors < 10) $display("TEST FAILED: gap inside an output symbol at cycle %0d", cycle);
      errors++;
    end
    if (rst_n && reo_out_valid && reo_out_ready) begin
      if (expected.size() == 0) begin
        if (errors < 10) $display("TEST FAILED: extra output beat at cycle %0d", cycle);
        errors++;
      end else begin
        if ({reo_out_last, reo_out_first, reo_out_bin, reo_out_tag, reo_out_data} !==
            expected[0]) begin
          if (errors < 10) begin
            $display("TEST FAILED: beat %0d at cycle %0d: last %0b first %0b bin %0d tag %h",
                     compared, cycle, reo_out_last, reo_out_first, reo_out_bin, reo_out_tag);
            $display("  data %h", reo_out_data);
            $display("  expected %h", expected[0]);
          end
          errors++;
        end
        if (reo_out_tag[MCH_TAG_BAD_BIT]) terminators++;
        outstanding[burst_of_beat[0]]--;
        void'(expected.pop_front());
        void'(burst_of_beat.pop_front());
        compared++;
      end
    end
  end

  // end of test and watchdog
  always @(posedge clk) begin
    if (stimulus_done && expected.size() == 0) begin
      repeat (50) @(posedge clk);
      if (reo_out_valid) begin
        $display("TEST FAILED: output still valid after the last beat");
        errors++;
      end
      $display("tb_reorder: input held %0d cycles for a free bank, %0d terminators", held_cycles,
               terminators);
      if (budget != 0 && held_cycles != 0) begin
        $display("TEST FAILED: the input was held in the budget run");
        errors++;
      end
      if (expect_hold != 0 && held_cycles == 0) begin
        $display("TEST FAILED: the banks never filled up");
        errors++;
      end
      if (errors == 0) $display("TEST PASSED (%0d beats compared)", compared);
      else $display("TEST FAILED: %0d mismatches", errors);
      $finish;
    end
    if (cycle > 2000000) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d beats compared, %0d expected left", cycle,
               compared, expected.size());
      $finish;
    end
  end

endmodule
