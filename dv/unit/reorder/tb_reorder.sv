// Reorder buffer testbench: random bursts of preambles and data symbols in bit-reversed
// order, g strobes, random input gaps and output stalls. A walker plays tracking: it walks a
// random pilot lattice of each symbol, checks every word, pops the record and sends the
// estimate credit later. The scoreboard keeps each data symbol in natural order and expects
// bin k to carry bin (k + 4g) mod N, both on the walk port and at the output.
module tb_reorder;

  `include "mch_all.vh"
  `include "mch_fft.vh"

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
  logic reo_head_valid;
  logic [MCH_TAG_W-1:0] reo_head_tag;
  logic reo_walk_valid;
  logic [MCH_BIN_W-1:0] reo_walk_bin;
  logic reo_walk_pop;
  logic [DATA_W-1:0] reo_walk_data;
  logic reo_credit;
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
      .reo_head_valid(reo_head_valid),
      .reo_head_tag(reo_head_tag),
      .reo_walk_valid(reo_walk_valid),
      .reo_walk_bin(reo_walk_bin),
      .reo_walk_pop(reo_walk_pop),
      .reo_walk_data(reo_walk_data),
      .reo_credit(reo_credit),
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
  int walk_checks;
  int walk_errors;

  // g strobes scheduled by the stimulus
  typedef struct {
    int due;
    logic [MCH_CTX_W-1:0] ctx;
    logic [MCH_G_W-1:0] g;
  } strobe_t;
  strobe_t strobes[$];

  // data symbols as sent, for the walker: tag, g, size and the natural bins
  typedef struct {
    logic [MCH_TAG_W-1:0] tag;
    int g;
    int nlog2;
    int full_end;
    logic [DATA_W-1:0] natural[];
  } symbol_t;
  symbol_t sent[$];
  int full_end_cycle[MCH_CTX_NUM];
  int out_end_cycle[$];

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

      // g comes within 40 cycles of the full-band preamble's end
      due = cycle + ((budget != 0) ? 32 : $urandom_range(40));
      strobes.push_back('{due, ctx[MCH_CTX_W-1:0], g[MCH_G_W-1:0]});
      full_end_cycle[ctx] = cycle;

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
        begin
          symbol_t entry;
          entry.tag = tag;
          entry.g = g;
          entry.nlog2 = nlog2;
          entry.full_end = full_end_cycle[ctx];
          entry.natural = new[n];
          for (int i = 0; i < n; i++) entry.natural[i] = natural[i];
          sent.push_back(entry);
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
      sent.delete();
      out_end_cycle.delete();
      for (int c = 0; c < MCH_CTX_NUM; c++) outstanding[c] = 0;
      wait (rst_n === 1'b1);
      @(negedge clk);
      run_bursts(bursts, bursts);
    end
    stimulus_done = 1'b1;
  end

  // strobes fire when due, one per cycle
  always @(posedge clk) begin
    reo_g_valid <= 1'b0;
    if (strobes.size() != 0) begin
      automatic int pick = -1;
      for (int i = 0; i < strobes.size(); i++) begin
        if (pick < 0 && strobes[i].due <= cycle) pick = i;
      end
      if (pick >= 0) begin
        reo_g_valid <= 1'b1;
        reo_g_ctx <= strobes[pick].ctx;
        reo_g <= strobes[pick].g;
        strobes.delete(pick);
      end
    end
  end

  // The walker plays tracking. A symbol's walk starts once its snapshot would be written: for
  // symbols 0 and 1 a channel pass after the full-band preamble (N + 160 + N/8 in the budget
  // run, random up to go_delay otherwise), later ones 56 cycles after the output of the symbol
  // two before has left. It reads a random lattice, one bin every other cycle in the budget run,
  // and sends the credit 50 cycles after its last read.
  logic [DATA_W-1:0] walk_expect_q[$];
  int credit_due[$];
  int walk_index;
  int walk_symbols;

  task automatic walk_one();
    symbol_t entry;
    int n;
    int spacing;
    int offset;
    int ready_at;
    int sym;
    entry = sent[0];
    n = 1 << entry.nlog2;
    sym = entry.tag[MCH_TAG_SYM_LSB+:MCH_SYM_W];
    if (budget != 0 && sym < 2) begin
      ready_at = entry.full_end + n + 160 + n / 8;
    end else if (budget != 0) begin
      while (out_end_cycle.size() <= walk_symbols - 2) @(negedge clk);
      ready_at = out_end_cycle[walk_symbols-2] + 56;
    end else begin
      ready_at = cycle + ((sym < 2) ? $urandom_range(go_delay) : $urandom_range(30));
    end
    while (cycle < ready_at) @(negedge clk);
    if (entry.tag[MCH_TAG_BAD_BIT]) begin
      reo_walk_pop = 1'b1;
      @(negedge clk);
      reo_walk_pop = 1'b0;
    end else begin
      spacing = $urandom_range(32, 8);
      offset = $urandom_range(spacing - 1);
      for (int bin = offset; bin < n; bin += spacing) begin
        while (budget == 0 && $urandom_range(99) < 20) @(negedge clk);
        if (budget != 0 && cycle % 2 == 1) @(negedge clk);
        reo_walk_valid = 1'b1;
        reo_walk_bin = bin[MCH_BIN_W-1:0];
        reo_walk_pop = (bin + spacing >= n);
        walk_expect_q.push_back(entry.natural[(bin+4*entry.g)&(n-1)]);
        @(negedge clk);
        reo_walk_valid = 1'b0;
        reo_walk_pop = 1'b0;
      end
      credit_due.push_back(cycle + ((budget != 0) ? 50 : $urandom_range(80, 10)));
    end
    void'(sent.pop_front());
    walk_symbols++;
    // the head drops for a cycle after a pop
    @(negedge clk);
  endtask

  initial begin
    walk_checks = 0;
    walk_errors = 0;
    forever begin
      reo_walk_valid = 1'b0;
      reo_walk_pop = 1'b0;
      reo_walk_bin = '0;
      walk_symbols = 0;
      walk_expect_q.delete();
      wait (rst_n === 1'b1);
      fork
        forever begin
          @(negedge clk);
          if (reo_head_valid && sent.size() != 0) begin
            if (reo_head_tag !== sent[0].tag) begin
              $display("TEST FAILED: walk head tag %h, expected %h", reo_head_tag, sent[0].tag);
              errors++;
            end
            walk_one();
          end
        end
        wait (rst_n === 1'b0);
      join_any
      disable fork;
    end
  end

  // walk answers four cycles after each request, and credits when due
  logic [MCH_REO_WALK_LAT-1:0] walk_pipe;

  always @(posedge clk) begin
    reo_credit <= 1'b0;
    if (!rst_n) begin
      walk_pipe <= '0;
      credit_due.delete();
    end else begin
      walk_pipe <= {walk_pipe[MCH_REO_WALK_LAT-2:0], reo_walk_valid};
      if (credit_due.size() != 0 && credit_due[0] <= cycle) begin
        reo_credit <= 1'b1;
        void'(credit_due.pop_front());
      end
      if (walk_pipe[MCH_REO_WALK_LAT-1]) begin
        walk_checks++;
        if (walk_expect_q.size() == 0 || reo_walk_data !== walk_expect_q[0]) begin
          if (walk_errors < 10) $display("TEST FAILED: walk word at cycle %0d", cycle);
          walk_errors++;
          errors++;
        end
        if (walk_expect_q.size() != 0) void'(walk_expect_q.pop_front());
      end
    end
  end

  // other consumers and the sink
  always @(posedge clk) begin
    took <= reo_in_take;
    other_ready <= ($urandom_range(99) >= other_stall);
    // the budget run's sink takes N + 2 cycles per symbol
    if (budget != 0) begin
      if (reo_out_valid && reo_out_ready && reo_out_last) sink_pause <= 2;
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
        if (reo_out_last) out_end_cycle.push_back(cycle);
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
      $display("tb_reorder: input held %0d cycles for free blocks, %0d terminators, %0d walk words",
               held_cycles, terminators, walk_checks);
      if (walk_checks == 0) begin
        $display("TEST FAILED: no walk word was checked");
        errors++;
      end
      if (budget != 0 && held_cycles != 0) begin
        $display("TEST FAILED: the input was held in the budget run");
        errors++;
      end
      if (expect_hold != 0 && held_cycles == 0) begin
        $display("TEST FAILED: the store never filled up");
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
