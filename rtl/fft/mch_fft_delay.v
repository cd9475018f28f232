// Feedback delay of exactly DEPTH steps for the FFT stages.
// Short delays are a shift register. Longer ones use the single-port RAM wrapper with
// two-entry words: the even step of a pair reads the word at the pair's address and
// the odd step writes the pair's two entries back to the same address.
module mch_fft_delay (
    clk,
    rst_n,
    dl_step,
    dl_in,
    dl_out,
    dl_warm
);

  parameter integer DEPTH = 16;
  parameter integer WIDTH = 36;
  parameter integer RAM_MIN_DEPTH = 32;

  input wire clk;
  input wire rst_n;
  input wire dl_step;
  input wire [WIDTH-1:0] dl_in;
  output wire [WIDTH-1:0] dl_out;
  output wire dl_warm;

  localparam integer WARM_W = $clog2(DEPTH + 1);
  localparam [WARM_W-1:0] WARM_END = DEPTH[WARM_W-1:0];

  reg [WARM_W-1:0] warm_q;

  // The contents are not reset, so the output means nothing until every entry has
  // been written once after reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm_q <= {WARM_W{1'b0}};
    end else if (dl_step && warm_q != WARM_END) begin
      warm_q <= warm_q + 1'b1;
    end
  end

  assign dl_warm = (warm_q == WARM_END);

  generate
    if (DEPTH < RAM_MIN_DEPTH) begin : g_flops

      reg [WIDTH-1:0] shift_q[0:DEPTH-1];
      integer i;

      // shift register
      always @(posedge clk) begin
        if (dl_step) begin
          shift_q[0] <= dl_in;
          for (i = 1; i < DEPTH; i = i + 1) begin
            shift_q[i] <= shift_q[i-1];
          end
        end
      end

      assign dl_out = shift_q[DEPTH-1];

    end else begin : g_ram

      // The RAM holds DEPTH/2 - 2 words. The two missing pairs are the read latency,
      // the hold register and the output register, which together make up 4 steps.
      localparam integer WORDS = DEPTH / 2 - 2;
      localparam integer AW = $clog2(WORDS);
      localparam integer LAST_WORD = WORDS - 1;
      localparam [AW-1:0] LAST_ADDR = LAST_WORD[AW-1:0];

      reg pair_odd_q;
      reg [AW-1:0] addr_q;
      reg [WIDTH-1:0] wbuf_q;
      reg [2*WIDTH-1:0] hold_q;
      reg [WIDTH-1:0] out_q;
      wire [2*WIDTH-1:0] ram_rdata;

      // The wrapper keeps a read word on its output until the next read, across the
      // write that comes between. The array is rounded up to a power of two so that no
      // address can fall outside it; the top words are never used.
      mch_ram_sp #(
          .DEPTH(1 << AW),
          .WIDTH(2 * WIDTH),
          .AW(AW)
      ) u_ram (
          .clk(clk),
          .ram_en(dl_step),
          .ram_we(pair_odd_q),
          .ram_addr(addr_q),
          .ram_wdata({dl_in, wbuf_q}),
          .ram_rdata(ram_rdata)
      );

      // step parity and word address
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pair_odd_q <= 1'b0;
          addr_q <= {AW{1'b0}};
        end else if (dl_step) begin
          pair_odd_q <= ~pair_odd_q;
          if (pair_odd_q) begin
            addr_q <= (addr_q == LAST_ADDR) ? {AW{1'b0}} : addr_q + 1'b1;
          end
        end
      end

      // Capture the word read at the previous even step. It sits on the wrapper's
      // output from two cycles after that read until one cycle after the next read,
      // so the next even step is the one moment that is safe whatever the stalls.
      always @(posedge clk) begin
        if (dl_step) begin
          if (!pair_odd_q) begin
            wbuf_q <= dl_in;
            hold_q <= ram_rdata;
            out_q  <= hold_q[2*WIDTH-1:WIDTH];
          end else begin
            out_q <= hold_q[WIDTH-1:0];
          end
        end
      end

      assign dl_out = out_q;

    end
  endgenerate

endmodule
