// RAM wrapper check: random reads and writes against a scoreboard, for several shapes
module tb_ram;

  localparam integer Ops = 4000;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  integer errors = 0;

  task automatic report_error(input string what);
    errors = errors + 1;
    $display("TEST FAILED: %s", what);
  endtask

  mch_ram_tb_shape #(.DEPTH(16384), .WIDTH(48), .AW(14), .OPS(Ops)) u_buffer_shape (.clk(clk));
  mch_ram_tb_shape #(.DEPTH(1024), .WIDTH(96), .AW(10), .OPS(Ops)) u_delay_shape (.clk(clk));
  mch_ram_tb_shape #(.DEPTH(512), .WIDTH(32), .AW(9), .OPS(Ops)) u_snapshot_shape (.clk(clk));
  mch_ram_tb_shape #(.DEPTH(256), .WIDTH(128), .AW(8), .OPS(Ops)) u_wide_shape (.clk(clk));
  mch_ram_tb_shape #(.DEPTH(64), .WIDTH(16), .AW(6), .OPS(Ops)) u_small_shape (.clk(clk));
  mch_ram_tb_shape #(.DEPTH(128), .WIDTH(512), .AW(7), .WIDE(1), .OPS(Ops)) u_block_shape (.clk(clk));
  mch_ram_tb_shape #(.DEPTH(1024), .WIDTH(256), .AW(10), .WIDE(1), .OPS(Ops)) u_preamble_shape (.clk(clk));

  initial begin
    wait (u_buffer_shape.done && u_delay_shape.done && u_snapshot_shape.done && u_wide_shape.done
          && u_small_shape.done && u_block_shape.done && u_preamble_shape.done);
    if (u_buffer_shape.errors + u_delay_shape.errors + u_snapshot_shape.errors + u_wide_shape.errors
        + u_small_shape.errors + u_block_shape.errors + u_preamble_shape.errors == 0
        && u_buffer_shape.checks > 0 && u_block_shape.checks > 0 && u_preamble_shape.checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // watchdog
  initial begin
    #200000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule

module mch_ram_tb_shape #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 32,
    parameter integer AW = 10,
    parameter integer WIDE = 0,
    parameter integer OPS = 1000
) (
    input wire clk
);

  reg ram_en = 1'b0;
  reg ram_we = 1'b0;
  reg [AW-1:0] ram_addr = '0;
  reg [WIDTH-1:0] ram_wdata = '0;
  wire [WIDTH-1:0] ram_rdata;

  reg [WIDTH-1:0] model[int];
  reg [WIDTH-1:0] expect_q[$];
  reg read_s1 = 1'b0;
  reg read_s2 = 1'b0;
  reg known_s1 = 1'b0;
  reg known_s2 = 1'b0;
  reg [WIDTH-1:0] expect_s1;
  reg [WIDTH-1:0] expect_s2;
  integer errors = 0;
  integer checks = 0;
  bit done = 1'b0;

  mch_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .AW(AW),
      .WIDE(WIDE)
  ) u_ram (
      .clk(clk),
      .ram_en(ram_en),
      .ram_we(ram_we),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // read pipeline of the scoreboard
  always @(posedge clk) begin
    read_s2 <= read_s1;
    known_s2 <= known_s1;
    expect_s2 <= expect_s1;
    if (read_s2 && known_s2) begin
      checks = checks + 1;
      if (ram_rdata !== expect_s2) begin
        errors = errors + 1;
        $display("TEST FAILED: depth %0d width %0d read %h expected %h", DEPTH, WIDTH, ram_rdata,
                 expect_s2);
      end
    end
  end

  initial begin
    integer op;
    integer address;
    reg [WIDTH-1:0] value;
    reg [WIDTH+31:0] random_bits;
    for (op = 0; op < OPS; op = op + 1) begin
      @(negedge clk);
      address = $urandom_range(DEPTH - 1, 0);
      if (op < 64) address = op;
      ram_en = ($urandom_range(3, 0) != 0);
      ram_we = (op < 64) || ($urandom_range(1, 0) == 1);
      ram_addr = address[AW-1:0];
      // Fill a wider word and truncate it: a 32-bit part-select that runs past the top of value
      // left Verilator's upper storage bits set, so equal words compared unequal.
      for (int bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 32) begin
        random_bits[bit_index+:32] = $urandom;
      end
      value = random_bits[WIDTH-1:0];
      ram_wdata = value;
      @(posedge clk);
      read_s1 <= ram_en && !ram_we;
      known_s1 <= model.exists(address);
      expect_s1 <= model.exists(address) ? model[address] : '0;
      if (ram_en && ram_we) model[address] = value;
    end
    @(negedge clk);
    ram_en = 1'b0;
    repeat (4) @(posedge clk);
    done = 1'b1;
  end

endmodule
