// Bit-exact tracking testbench: bursts from gen_track.py go in at the FFT output, through the
// reorder buffer and tracking's pilot walk; every corrected bin, class, frequency step, slip
// request and burst result must equal the reference model's.
module tb_track_exact;

  `include "mch_all.vh"
  `include "mch_track.vh"

  localparam integer DATA_W = MCH_CHAINS * MCH_CPLX_W;

  `include "tb_track_harness.svh"

  string vectors;
  int bursts;
  int nsym;
  int nlog2;
  int n_size;
  int freq_count;
  int slip_count;
  int cy_stall;
  int in_gap;
  int errors;
  int cy_seen;
  int symbols_done;
  int freq_seen;
  int slip_seen;
  int cor_seen;
  int res_seen;
  logic [31:0] tables[0:143];
  int in_file;
  int nat_file;
  int exp_file;
  int freq_file;
  int slip_file;
  int res_file;
  int ctx_file;
  int burst_ctx[16];
  int burst_g[16];
  int nat_pending;
  int nat_burst_symbols;

  // snapshot writes of later symbols, issued as the channel estimator would during an output pass
  typedef struct {
    logic bank;
    logic odd;
    int idx;
    logic [DATA_W-1:0] data;
  } snap_write_t;
  snap_write_t snap_queue[$];
  logic [DATA_W-1:0] symbol_snap[0:16*512-1];
  int snap_per_symbol;
  int burst_spacing;

  assign in_take = in_valid & in_ready;

  always @(posedge clk) begin
    pn_q1 <= tables[pn_addr];
    pn_data <= pn_q1;
    pat_q1 <= tables[128+pat_addr][MCH_PAT_W-1:0];
    pat_data <= pat_q1;
    #0.1 cy_ready = ($urandom % 100) >= cy_stall;
  end

  initial begin
    int handle;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "TEST FAILED: no +vectors");
    if (!$value$plusargs("cy_stall=%d", cy_stall)) cy_stall = 0;
    if (!$value$plusargs("in_gap=%d", in_gap)) in_gap = 0;
    if (!$value$plusargs("snap_per_symbol=%d", snap_per_symbol)) snap_per_symbol = 0;
    handle = $fopen({vectors, "/count.txt"}, "r");
    if (handle == 0 ||
        $fscanf(handle, "%d %d %d %d %d", bursts, nsym, nlog2, freq_count, slip_count) != 5) begin
      $fatal(1, "TEST FAILED: cannot read the counts");
    end
    $fclose(handle);
    n_size = 1 << nlog2;
    $readmemh({vectors, "/tables.hex"}, tables);
    in_file = $fopen({vectors, "/in.txt"}, "r");
    nat_file = $fopen({vectors, "/nat.txt"}, "r");
    exp_file = $fopen({vectors, "/exp.txt"}, "r");
    freq_file = $fopen({vectors, "/freq.txt"}, "r");
    slip_file = $fopen({vectors, "/slip.txt"}, "r");
    res_file = $fopen({vectors, "/res.txt"}, "r");
    ctx_file = $fopen({vectors, "/ctx.txt"}, "r");
    if (in_file == 0 || nat_file == 0 || exp_file == 0 || freq_file == 0 || slip_file == 0 ||
        res_file == 0 || ctx_file == 0) begin
      $fatal(1, "TEST FAILED: missing vector files");
    end
  end

  function automatic logic [MCH_TAG_W-1:0] preamble_tag(int ctx, int kind);
    logic [MCH_TAG_W-1:0] tag;
    tag = '0;
    tag[MCH_TAG_CTX_LSB+:MCH_CTX_W] = ctx;
    tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] = kind;
    tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W] = nlog2;
    return tag;
  endfunction

  task automatic beat(input logic first, input logic last, input int bin,
                      input logic [MCH_TAG_W-1:0] tag, input logic [DATA_W-1:0] data);
    while (($urandom % 100) < in_gap) begin
      in_valid = 1'b0;
      @(posedge clk);
      #0.1;
    end
    in_valid = 1'b1;
    in_first = first;
    in_last = last;
    in_bin = bin;
    in_tag = tag;
    in_data = data;
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    #0.1;
    in_valid = 1'b0;
  endtask

  // stimulus: per burst the snapshot, the binding, both preambles and the data windows
  initial begin
    logic [DATA_W-1:0] snap_mem[0:511];
    logic [MCH_CTX_REC_W-1:0] record;
    in_valid = 1'b0;
    g_valid = 1'b0;
    go_valid = 1'b0;
    snap_valid = 1'b0;
    nat_pending = 0;
    #0.5 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.2 rst_n = 1'b1;
    @(posedge clk);
    #0.1;
    for (int b = 0; b < bursts; b++) begin
      int ctx, used, spacing, period, cp, mask, loop_word, hyst_word, g;
      if ($fscanf(ctx_file, "%d %d %d %d %d %d %d %d %d", ctx, used, spacing, period, cp, mask,
                  loop_word, hyst_word, g) != 9) begin
        $fatal(1, "TEST FAILED: short context list");
      end
      burst_ctx[b] = ctx;
      burst_g[b] = g;
      record = '0;
      for (int i = 0; i < MCH_CTX_REC_W; i += 32) record[i+:32] = $urandom;
      record[MCH_CTX_DESC_LSB+MCH_DESC_USED_LSB+:12] = used;
      record[MCH_CTX_DESC_LSB+MCH_DESC_PSPACE_LSB+:6] = spacing;
      record[MCH_CTX_DESC_LSB+MCH_DESC_PPERIOD_LSB+:5] = period;
      record[MCH_CTX_DESC_LSB+MCH_DESC_CP_LSB+:11] = cp;
      record[MCH_CTX_DESC_LSB+MCH_DESC_CHAINS_LSB+:4] = mask;
      record[MCH_CTX_DESC_LSB+MCH_DESC_TSET_BIT] = 1'b0;
      record[MCH_CTX_SHD_LSB+32*MCH_SHD_TRK_LOOP+:32] = loop_word;
      record[MCH_CTX_SHD_LSB+32*MCH_SHD_TRK_HYST+:32] = hyst_word;
      // the previous burst's symbols leave before this burst's bank is written
      while (symbols_done < b * nsym) @(posedge clk);
      #0.1;
      u_store.write_record(ctx, record);
      burst_spacing = spacing;
      if (snap_per_symbol != 0) begin
        if (nsym > 16) $fatal(1, "TEST FAILED: at most 16 symbols with a snapshot per symbol");
        for (int j = 0; j < nsym; j++) begin
          $readmemh($sformatf("%s/snap%0d_%0d.hex", vectors, b, j), symbol_snap, j * 512);
        end
        for (int odd = 0; odd < 2 && odd < nsym; odd++) begin
          for (int m = 0; m < (n_size + spacing - 1) / spacing; m++) begin
            snap_queue.push_back('{b % 2, odd, m, symbol_snap[odd*512+m]});
          end
        end
        while (snap_queue.size() > 0 || snap_valid) @(posedge clk);
        #0.1;
      end
      $readmemh($sformatf("%s/snap%0d.hex", vectors, b), snap_mem);
      for (int odd = 0; odd < 2 && snap_per_symbol == 0; odd++) begin
        for (int m = 0; m < (n_size + spacing - 1) / spacing; m++) begin
          snap_valid = 1'b1;
          snap_bank = b % 2;
          snap_odd = odd;
          snap_idx = m;
          snap_data = snap_mem[m];
          @(posedge clk);
          #0.1;
        end
      end
      snap_valid = 1'b0;
      g_valid = 1'b1;
      g_ctx = ctx;
      g_value = g;
      @(posedge clk);
      #0.1 g_valid = 1'b0;
      for (int kind = 0; kind < 2; kind++) begin
        for (int i = 0; i < n_size; i++) begin
          beat(i == 0, i == n_size - 1, i, preamble_tag(ctx, kind), '0);
        end
      end
      go_valid = 1'b1;
      go_ctx = ctx;
      @(posedge clk);
      #0.1 go_valid = 1'b0;
      for (int j = 0; j < nsym; j++) begin
        for (int i = 0; i < n_size; i++) begin
          int first, last, bin;
          logic [MCH_TAG_W-1:0] tag;
          logic [DATA_W-1:0] data;
          if ($fscanf(in_file, "%d %d %h %h %h", first, last, bin, tag, data) != 5) begin
            $fatal(1, "TEST FAILED: short input vectors");
          end
          beat(first, last, bin, tag, data);
        end
      end
    end
  end

  // the snapshot of symbol j + 2 at each lattice index as symbol j passes that bin
  always @(posedge clk) begin
    if (rst_n && cy_valid && cy_ready && snap_per_symbol != 0) begin
      int symbol;
      symbol = cy_tag[MCH_TAG_SYM_LSB+:MCH_SYM_W];
      if (symbol + 2 < nsym && cy_bin % burst_spacing == 0) begin
        snap_queue.push_back('{(symbols_done / nsym) % 2, symbol % 2, cy_bin / burst_spacing,
                               symbol_snap[(symbol+2)*512+cy_bin/burst_spacing]});
      end
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      #0.1;
      if (snap_queue.size() > 0) begin
        snap_write_t entry;
        entry = snap_queue.pop_front();
        snap_valid = 1'b1;
        snap_bank = entry.bank;
        snap_odd = entry.odd;
        snap_idx = entry.idx;
        snap_data = entry.data;
      end else if (snap_per_symbol != 0) begin
        snap_valid = 1'b0;
      end
    end
  end

  // every corrected bin and every loop output against the model
  always @(posedge clk) begin
    if (rst_n && cy_valid && cy_ready) begin
      int expected_class;
      logic [DATA_W-1:0] expected_data;
      if ($fscanf(exp_file, "%d %h", expected_class, expected_data) != 2) begin
        errors++;
        $display("extra corrected bin");
      end else if (cy_class != expected_class || cy_data !== expected_data) begin
        errors++;
        if (errors < 10) begin
          $display("bin %0d of symbol %0d: class %0d data %h, expected class %0d data %h", cy_bin,
                   cy_tag[MCH_TAG_SYM_LSB+:MCH_SYM_W], cy_class, cy_data, expected_class,
                   expected_data);
        end
      end
      cy_seen++;
      if (cy_last) symbols_done++;
    end
    if (rst_n && freq_valid) begin
      int ctx;
      logic [31:0] delta;
      if ($fscanf(freq_file, "%d %h", ctx, delta) != 2 || ctx != freq_ctx || delta != freq_delta) begin
        errors++;
        $display("frequency step ctx %0d delta %h not expected", freq_ctx, freq_delta);
      end
      freq_seen++;
    end
    if (rst_n && slip_valid) begin
      int ctx, delta;
      if ($fscanf(slip_file, "%d %d", ctx, delta) != 2 || ctx != slip_ctx || delta != slip_delta) begin
        errors++;
        $display("slip request ctx %0d delta %b not expected", slip_ctx, slip_delta);
      end
      slip_seen++;
    end
    if (rst_n && cor_valid) begin
      if (cor_sym != cor_seen % nsym) begin
        errors++;
        $display("correction record for symbol %0d, expected %0d", cor_sym, cor_seen % nsym);
      end
      cor_seen++;
    end
    if (rst_n && res_valid) begin
      int ctx, slips, stuffs;
      if ($fscanf(res_file, "%d %d %d", ctx, slips, stuffs) != 3 || ctx != res_ctx ||
          slips != res_slips || stuffs != res_stuffs) begin
        errors++;
        $display("burst result ctx %0d slips %0d stuffs %0d not expected", res_ctx, res_slips,
                 res_stuffs);
      end
      res_seen++;
    end
  end

  initial begin
    int cycles;
    errors = 0;
    cy_seen = 0;
    symbols_done = 0;
    freq_seen = 0;
    slip_seen = 0;
    res_seen = 0;
    cor_seen = 0;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (bursts > 0 && symbols_done == bursts * nsym) begin
        repeat (100) @(posedge clk);
        $display("%0d bins, %0d frequency steps, %0d slips, %0d burst results checked", cy_seen,
                 freq_seen, slip_seen, res_seen);
        if (cor_seen != bursts * nsym) begin
          errors++;
          $display("%0d correction records, expected one per symbol (%0d)", cor_seen,
                   bursts * nsym);
        end
        if (freq_seen != freq_count || slip_seen != slip_count || res_seen != bursts) begin
          errors++;
          $display("expected %0d frequency steps, %0d slips, %0d burst results", freq_count,
                   slip_count, bursts);
        end
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
      end
      if (cycles > 2000000) begin
        $display("TEST FAILED: watchdog after %0d symbols", symbols_done);
        $finish;
      end
    end
  end

endmodule
