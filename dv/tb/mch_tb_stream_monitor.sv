// AXI4-Stream protocol rules for one stream: valid held until ready, payload stable while stalled, quiet in reset
module mch_tb_stream_monitor #(
    parameter int    DW = 256,
    parameter int    UW = 1,
    parameter string NAME = "stream",
    // 1 when the block drives valid (an output), 0 when it drives ready (an input)
    parameter bit    BLOCK_IS_SOURCE = 1
) (
    input logic          clk,
    input logic          rst_n,
    input logic [DW-1:0] tdata,
    input logic          tvalid,
    input logic          tready,
    input logic          tlast,
    input logic [UW-1:0] tuser
);

  int unsigned transfers = 0;

  always @(posedge clk) if (rst_n && tvalid && tready) transfers++;

  // The first clock edge of the simulation is not judged. At power-up a synchronizer flop whose random start
  // value is already low gives the flops behind it no falling edge, so their clear acts only at that edge.
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  generate
    if (BLOCK_IS_SOURCE) begin : g_source
      // nothing offered in reset
      a_quiet_in_reset : assert property (@(posedge clk) !rst_n && started |-> !tvalid)
      else $error("%s: tvalid high in reset", NAME);

      a_valid_known : assert property (@(posedge clk) rst_n |-> !$isunknown(tvalid))
      else $error("%s: tvalid unknown", NAME);

      a_payload_known : assert property (@(posedge clk) rst_n && tvalid |-> !$isunknown({tdata, tlast, tuser}))
      else $error("%s: payload unknown while valid", NAME);

      a_valid_held : assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
      else $error("%s: tvalid dropped before ready", NAME);

      a_payload_stable : assert property (@(posedge clk) disable iff (!rst_n)
          tvalid && !tready |=> $stable(tdata) && $stable(tlast) && $stable(tuser))
      else $error("%s: payload changed while stalled", NAME);
    end else begin : g_sink
      a_not_ready_in_reset : assert property (@(posedge clk) !rst_n && started |-> !tready)
      else $error("%s: tready high in reset", NAME);

      a_ready_known : assert property (@(posedge clk) rst_n |-> !$isunknown(tready))
      else $error("%s: tready unknown", NAME);
    end
  endgenerate

endmodule
