// Double correlator divider: done exactly 33 cycles after the last start, never without one or after a flush
module mch_formal_dcor_div_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic done
);

  logic started_q;
  logic [5:0] since_q;

  always_ff @(posedge clk or negedge rst_n) begin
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

  a_done_timing :
  assert property (@(posedge clk) disable iff (!rst_n) done == (started_q && since_q == 6'd33));

endmodule
