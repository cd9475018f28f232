// Double correlator divider timing for the prover, bound into mch_dcor_div: done pulses exactly
// 33 cycles after the last start, and never without a start since reset or the last flush.
module mch_formal_dcor_div_props #(
    parameter integer COUNT_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire start,
    input wire done,
    input wire busy,
    input wire [COUNT_W-1:0] count
);

  localparam [5:0] DoneAfter = 6'd33;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ghost: cycles since the last start, saturating; a flush forgets the start
  reg started_q;
  reg [5:0] since_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      since_q   <= 6'd0;
    end else if (flush) begin
      started_q <= 1'b0;
      since_q   <= 6'd0;
    end else if (start) begin
      started_q <= 1'b1;
      since_q   <= 6'd1;
    end else if (started_q && since_q != 6'd63) begin
      since_q <= since_q + 6'd1;
    end
  end

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (rst_n && !init_q) begin
      assert (done == (started_q && since_q == DoneAfter));

      // strengthening invariants
      assert (busy == (started_q && since_q >= 6'd1 && since_q <= 6'd32));
      assert (!busy || count == since_q - 6'd1);
      assert (started_q || since_q == 6'd0);
    end
  end

endmodule
