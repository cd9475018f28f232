// Sync-only formatter testbench: generated bursts in, expected header, symbol and terminator
// beats and done pulses out, with random input gaps and output stalls.
module tb_symout;

  `include "mch_all.vh"

  localparam integer DATA_W = MCH_CHAINS * MCH_CPLX_W;
  localparam integer NV_W = MCH_CHAINS * MCH_NV_W;
  localparam integer IN_W = 2 + 1 + 1 + MCH_CHAINS + 2 + 16 + MCH_TAG_W + NV_W + 2 * DATA_W;
  localparam integer SYM_W = MCH_CHAINS * 2 * MCH_CPLX_W;
  localparam integer EXP_W = 1 + MCH_OUT_USER_W + SYM_W;
  localparam integer MAX_BEATS = 1 << 16;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic sym_in_valid;
  logic sym_in_ready;
  logic [DATA_W-1:0] sym_in_y;
  logic [DATA_W-1:0] sym_in_h;
  logic [NV_W-1:0] sym_in_nv;
  logic [MCH_CLASS_W-1:0] sym_in_class;
  logic [MCH_BIN_W-1:0] sym_in_bin;
  logic sym_in_first;
  logic sym_in_last;
  logic [MCH_TAG_W-1:0] sym_in_tag;
  logic [MCH_CHAINS-1:0] sym_in_mask;
  logic [SYM_W-1:0] m_sym_tdata;
  logic m_sym_tvalid;
  logic m_sym_tready;
  logic m_sym_tlast;
  logic [MCH_OUT_USER_W-1:0] m_sym_tuser;
  logic sym_done_valid;
  logic [MCH_CTX_W-1:0] sym_done_ctx;
  logic [MCH_SYM_W-1:0] sym_done_nsym;

  mch_symout dut (
      .clk(clk),
      .rst_n(rst_n),
      .sym_in_valid(sym_in_valid),
      .sym_in_ready(sym_in_ready),
      .sym_in_y(sym_in_y),
      .sym_in_h(sym_in_h),
      .sym_in_nv(sym_in_nv),
      .sym_in_class(sym_in_class),
      .sym_in_bin(sym_in_bin),
      .sym_in_first(sym_in_first),
      .sym_in_last(sym_in_last),
      .sym_in_tag(sym_in_tag),
      .sym_in_mask(sym_in_mask),
      .m_sym_tdata(m_sym_tdata),
      .m_sym_tvalid(m_sym_tvalid),
      .m_sym_tready(m_sym_tready),
      .m_sym_tlast(m_sym_tlast),
      .m_sym_tuser(m_sym_tuser),
      .sym_done_valid(sym_done_valid),
      .sym_done_ctx(sym_done_ctx),
      .sym_done_nsym(sym_done_nsym)
  );

  always #1 clk = ~clk;

  logic [IN_W-1:0] in_mem[MAX_BEATS];
  logic [EXP_W-1:0] exp_mem[MAX_BEATS];
  logic [15:0] done_mem[MAX_BEATS];
  int in_count;
  int exp_count;
  int done_count;
  int sym_count;
  int in_gap;
  int out_stall;
  int in_index;
  int exp_index;
  int done_index;
  int errors;
  int cycle;
  int watchdog;
  int reset_burst;
  int burst_in[MAX_BEATS];
  int burst_exp[MAX_BEATS];
  int burst_done[MAX_BEATS];
  int burst_sym[MAX_BEATS];
  bit in_reset_window;
  string vectors;

  task automatic present(input int index);
    logic [IN_W-1:0] word;
    int position;
    word = in_mem[index];
    position = 0;
    sym_in_y = word[position+:DATA_W];
    position += DATA_W;
    sym_in_h = word[position+:DATA_W];
    position += DATA_W;
    sym_in_nv = word[position+:NV_W];
    position += NV_W;
    sym_in_tag = word[position+:MCH_TAG_W];
    position += MCH_TAG_W;
    position += 16 + 2;
    sym_in_mask = word[position+:MCH_CHAINS];
    position += MCH_CHAINS;
    sym_in_last = word[position];
    sym_in_first = word[position+1];
    sym_in_class = word[position+2+:2];
    sym_in_bin = $urandom;
  endtask

  initial begin
    int handle;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "TEST FAILED: no +vectors");
    if (!$value$plusargs("in_gap=%d", in_gap)) in_gap = 0;
    if (!$value$plusargs("out_stall=%d", out_stall)) out_stall = 0;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    if (!$value$plusargs("reset_burst=%d", reset_burst)) reset_burst = 0;
    handle = $fopen({vectors, "/eq_count.txt"}, "r");
    if (handle == 0 || $fscanf(handle, "%d %d %d %d", in_count, exp_count, done_count, sym_count) != 4) begin
      $fatal(1, "TEST FAILED: cannot read the vector counts");
    end
    $fclose(handle);
    $readmemh({vectors, "/eq_in.hex"}, in_mem, 0, in_count - 1);
    exp_count = sym_count;
    if (exp_count > 0) $readmemh({vectors, "/sym_exp.hex"}, exp_mem, 0, exp_count - 1);
    $readmemh({vectors, "/eq_done.hex"}, done_mem, 0, done_count - 1);
    handle = $fopen({vectors, "/eq_bursts.txt"}, "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot read the burst starts");
    for (int b = 0; b < done_count; b++) begin
      if ($fscanf(handle, "%d %d %d %d", burst_in[b], burst_exp[b], burst_done[b], burst_sym[b]) != 4) begin
        $fatal(1, "TEST FAILED: short burst list");
      end
    end
    $fclose(handle);
    if (reset_burst >= done_count) $fatal(1, "TEST FAILED: +reset_burst beyond the bursts");
    $display("vectors: %0d input beats, %0d output beats, %0d bursts", in_count, exp_count,
             done_count);
  end

  // driver
  initial begin
    sym_in_valid = 1'b0;
    in_index = 0;
    m_sym_tready = 1'b0;
    #0.5 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.2 rst_n = 1'b1;
    while (in_index < in_count) begin
      @(posedge clk);
      #0.1;
      if (sym_in_valid && sym_in_ready) begin
        in_index++;
        sym_in_valid = 1'b0;
        sym_in_mask = $urandom;
      end
      // reset in the middle of the burst before reset_burst, then resume at reset_burst with
      // a beat presented in the first cycle after the release
      if (reset_burst > 0 && !in_reset_window &&
          in_index == (burst_in[reset_burst-1] + burst_in[reset_burst]) / 2) begin
        in_reset_window = 1'b1;
        repeat (7) @(posedge clk);
        #0.1 rst_n = 1'b0;
        sym_in_valid = 1'b0;
        repeat (3) @(posedge clk);
        in_index = burst_in[reset_burst];
        exp_index = burst_sym[reset_burst];
        done_index = burst_done[reset_burst];
        present(in_index);
        sym_in_valid = 1'b1;
        #0.2 rst_n = 1'b1;
      end
      if (!sym_in_valid && in_index < in_count && ($urandom % 100) >= in_gap) begin
        present(in_index);
        sym_in_valid = 1'b1;
      end
    end
  end

  // sink with random stalls
  always @(posedge clk) begin
    #0.1 m_sym_tready = rst_n && (($urandom % 100) >= out_stall);
  end

  // check every accepted beat and every done pulse in order
  always @(posedge clk) begin
    if (rst_n && m_sym_tvalid && m_sym_tready) begin
      if (exp_index >= exp_count) begin
        $error("extra output beat %h", m_sym_tdata);
        errors++;
      end else if ({m_sym_tlast, m_sym_tuser, m_sym_tdata} !== exp_mem[exp_index]) begin
        errors++;
        if (errors < 20) begin
          $display("MISMATCH beat %0d: got last %b user %h data %h, expected %h", exp_index,
                   m_sym_tlast, m_sym_tuser, m_sym_tdata, exp_mem[exp_index]);
        end
      end
      exp_index++;
    end
    if (rst_n && sym_done_valid) begin
      if (done_index >= done_count || {1'b0, sym_done_ctx, sym_done_nsym} !== done_mem[done_index]) begin
        errors++;
        $display("MISMATCH done %0d: got ctx %0d nsym %0d, expected %h", done_index, sym_done_ctx,
                 sym_done_nsym, done_mem[done_index]);
      end
      done_index++;
    end
  end

  initial begin
    cycle = 0;
    errors = 0;
    exp_index = 0;
    done_index = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (done_index == done_count && exp_index == exp_count && in_index == in_count) begin
        repeat (50) @(posedge clk);
        if (errors == 0 && exp_index == exp_count && done_index == done_count) begin
          $display("%0d beats and %0d bursts checked", exp_index, done_index);
          $display("TEST PASSED");
        end else begin
          $display("TEST FAILED: %0d errors", errors);
        end
        $finish;
      end
      if (cycle > watchdog) begin
        $display("TEST FAILED: watchdog, %0d of %0d beats and %0d of %0d bursts", exp_index,
                 exp_count, done_index, done_count);
        $finish;
      end
    end
  end

endmodule
