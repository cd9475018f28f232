// Skid stage check: random valid and ready against a reference queue, with resets in traffic
module tb_skid;

  localparam integer Width = 24;

  reg clk = 1'b0;
  always #2 clk = ~clk;

  // reset falls after time zero so that the flops see its edge
  reg rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  reg in_valid = 1'b0;
  reg [Width-1:0] in_data = '0;
  reg out_ready = 1'b0;
  wire in_ready;
  wire out_valid;
  wire [Width-1:0] out_data;

  integer beats = 2000;
  integer in_rate = 70;
  integer out_rate = 70;
  integer reset_at = 0;
  integer errors = 0;
  integer passed = 0;
  integer cycles = 0;
  integer ready_after_reset = 0;
  reg [Width-1:0] expect_q[$];
  reg [Width-1:0] next_value = '0;
  reg took = 1'b0;

  mch_skid #(
      .WIDTH(Width)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .skid_in_valid(in_valid),
      .skid_in_ready(in_ready),
      .skid_in_data(in_data),
      .skid_out_valid(out_valid),
      .skid_out_ready(out_ready),
      .skid_out_data(out_data)
  );

  task automatic report_error(input string what);
    errors = errors + 1;
    $display("TEST FAILED: %s", what);
  endtask

  // scoreboard at the clock edge
  always @(posedge clk) begin
    took <= in_valid && in_ready;
    if (rst_n) begin
      cycles <= cycles + 1;
      if (in_valid && in_ready) expect_q.push_back(in_data);
      if (in_rate == 100 && out_rate == 100 && cycles > 2 && in_valid && !in_ready) begin
        report_error("bubble with both sides always willing");
      end
      if (out_valid && out_ready) begin
        if (expect_q.size() == 0) begin
          report_error("beat out of an empty stage");
        end else if (out_data !== expect_q[0]) begin
          report_error($sformatf("beat %h, expected %h", out_data, expect_q[0]));
          void'(expect_q.pop_front());
        end else begin
          void'(expect_q.pop_front());
          passed <= passed + 1;
        end
      end
    end
  end

  // source: holds valid and data until taken
  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      if (!in_valid || took) begin
        next_value = next_value + 1'b1;
        in_valid <= ($urandom_range(99, 0) < in_rate);
        in_data <= next_value;
      end
      out_ready <= ($urandom_range(99, 0) < out_rate);
    end
  end

  initial begin
    void'($value$plusargs("beats=%d", beats));
    void'($value$plusargs("in_rate=%d", in_rate));
    void'($value$plusargs("out_rate=%d", out_rate));
    void'($value$plusargs("reset_at=%d", reset_at));
    repeat (3) @(posedge clk);
    if (in_ready || out_valid) report_error("ready or valid during reset");
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (!in_ready) report_error("no ready in the first cycle after reset");
    if (reset_at > 0) begin
      wait (cycles == reset_at);
      @(negedge clk);
      rst_n = 1'b0;
      expect_q.delete();
      #1;
      if (in_ready || out_valid) report_error("ready or valid during reset in traffic");
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      #1;
      if (!in_ready) report_error("no ready in the first cycle after the second reset");
    end
    wait (passed >= beats);
    if (errors == 0) begin
      $display("skid stage: %0d beats in %0d cycles", passed, cycles);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #800000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
