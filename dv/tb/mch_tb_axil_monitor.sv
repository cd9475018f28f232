// AXI4-Lite slave-side rules: responses held until taken, one response per request, quiet in reset
module mch_tb_axil_monitor (
    input logic        clk,
    input logic        rst_n,
    input logic        awvalid,
    input logic        awready,
    input logic        wvalid,
    input logic        wready,
    input logic [1:0]  bresp,
    input logic        bvalid,
    input logic        bready,
    input logic        arvalid,
    input logic        arready,
    input logic [31:0] rdata,
    input logic [1:0]  rresp,
    input logic        rvalid,
    input logic        rready
);

  import mch_tb_pkg::*;

  int reads_open = 0;
  int aw_taken = 0;
  int w_taken = 0;

  // the first clock edge is not judged, as in the stream monitor
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  a_quiet_in_reset : assert property (@(posedge clk) !rst_n && started |-> !(awready || wready || arready || bvalid || rvalid))
  else $error("AXI4-Lite: ready or valid high in reset");

  a_known : assert property (@(posedge clk) rst_n |-> !$isunknown({awready, wready, arready, bvalid, rvalid}))
  else $error("AXI4-Lite: handshake signal unknown");

  a_b_held : assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(bresp))
  else $error("AXI4-Lite: write response dropped or changed before bready");

  a_r_held : assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp))
  else $error("AXI4-Lite: read data dropped or changed before rready");

  a_r_known : assert property (@(posedge clk) rst_n && rvalid |-> !$isunknown({rdata, rresp}))
  else $error("AXI4-Lite: read data unknown while valid");

  // a response follows its request by at least one cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_taken = 0;
      w_taken = 0;
      reads_open = 0;
    end else begin
      if (bvalid && bready) begin
        if (aw_taken == 0 || w_taken == 0) fail("AXI4-Lite: write response without an accepted address and data");
        else begin
          aw_taken--;
          w_taken--;
        end
      end
      if (rvalid && rready) begin
        if (reads_open == 0) fail("AXI4-Lite: read data without an accepted address");
        else reads_open--;
      end
      if (awvalid && awready) aw_taken++;
      if (wvalid && wready) w_taken++;
      if (arvalid && arready) reads_open++;
    end
  end

endmodule
