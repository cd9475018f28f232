// AXI4-Lite master with blocking write and read tasks
module mch_tb_axil_master #(
    parameter int AW = 16,
    parameter int DW = 32,
    parameter int TIMEOUT = 2000
) (
    input  logic            clk,
    input  logic            rst_n,
    output logic [AW-1:0]   awaddr,
    output logic [2:0]      awprot,
    output logic            awvalid,
    input  logic            awready,
    output logic [DW-1:0]   wdata,
    output logic [DW/8-1:0] wstrb,
    output logic            wvalid,
    input  logic            wready,
    input  logic [1:0]      bresp,
    input  logic            bvalid,
    output logic            bready,
    output logic [AW-1:0]   araddr,
    output logic [2:0]      arprot,
    output logic            arvalid,
    input  logic            arready,
    input  logic [DW-1:0]   rdata,
    input  logic [1:0]      rresp,
    input  logic            rvalid,
    output logic            rready
);

  import mch_tb_pkg::*;

  // random skew between the address and data channels and slow response ready
  int unsigned skew_max = 0;
  int unsigned resp_delay_max = 0;
  longint unsigned write_cycle = 0;
  longint unsigned read_cycle = 0;
  longint unsigned cycle = 0;
  bit cut_by_reset = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Tasks are entered between a rising and a falling edge. Requests are driven at the falling edge and
  // responses sampled just after it, where they already hold what the next rising edge sees; this keeps
  // every simulator's event order out of the handshake.
  typedef struct {
    logic [AW-1:0] awaddr;
    logic awvalid;
    logic [DW-1:0] wdata;
    logic [DW/8-1:0] wstrb;
    logic wvalid;
    logic bready;
    logic [AW-1:0] araddr;
    logic arvalid;
    logic rready;
  } drive_t;

  typedef struct {
    logic rst_n;
    logic awready;
    logic wready;
    logic [1:0] bresp;
    logic bvalid;
    logic arready;
    logic [DW-1:0] rdata;
    logic [1:0] rresp;
    logic rvalid;
    longint unsigned cycle;
  } sample_t;

  drive_t want;
  sample_t seen;

  initial begin
    want = '{default: '0};
    awprot = '0;
    arprot = '0;
    apply();
  end

  function automatic void apply();
    awaddr = want.awaddr;
    awvalid = want.awvalid;
    wdata = want.wdata;
    wstrb = want.wstrb;
    wvalid = want.wvalid;
    bready = want.bready;
    araddr = want.araddr;
    arvalid = want.arvalid;
    rready = want.rready;
  endfunction

  always @(negedge clk) apply();

  task automatic next_edge();
    @(negedge clk);
    #1;
    seen.rst_n = rst_n;
    seen.awready = awready;
    seen.wready = wready;
    seen.bresp = bresp;
    seen.bvalid = bvalid;
    seen.arready = arready;
    seen.rdata = rdata;
    seen.rresp = rresp;
    seen.rvalid = rvalid;
    seen.cycle = cycle;
    @(posedge clk);
  endtask

  function automatic int unsigned pick(int unsigned limit);
    return limit == 0 ? 0 : $urandom_range(limit);
  endfunction

  // a reset ends the access without a response
  function automatic void abandon();
    want.awvalid = 1'b0;
    want.wvalid = 1'b0;
    want.arvalid = 1'b0;
    want.bready = 1'b0;
    want.rready = 1'b0;
    apply();
  endfunction

  task automatic write(input logic [AW-1:0] address, input logic [DW-1:0] data, output logic [1:0] resp,
                       input logic [DW/8-1:0] strobe = '1);
    int unsigned aw_delay, w_delay, waited;
    bit aw_done, w_done;
    aw_delay = pick(skew_max);
    w_delay = pick(skew_max);
    aw_done = 0;
    w_done = 0;
    waited = 0;
    cut_by_reset = 0;
    resp = 2'bxx;
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_delay == 0) begin
        want.awaddr = address;
        want.awvalid = 1'b1;
      end
      if (!w_done && w_delay == 0) begin
        want.wdata = data;
        want.wstrb = strobe;
        want.wvalid = 1'b1;
      end
      next_edge();
      if (!seen.rst_n) begin
        abandon();
        cut_by_reset = 1;
        return;
      end
      if (want.awvalid && seen.awready) begin
        aw_done = 1;
        want.awvalid = 1'b0;
      end
      if (want.wvalid && seen.wready) begin
        w_done = 1;
        want.wvalid = 1'b0;
      end
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      if (++waited > TIMEOUT) begin
        fail($sformatf("AXI4-Lite write 0x%04h: address or data not accepted in %0d cycles", address, TIMEOUT));
        abandon();
        return;
      end
    end
    write_cycle = seen.cycle;
    repeat (pick(resp_delay_max)) next_edge();
    want.bready = 1'b1;
    waited = 0;
    do begin
      next_edge();
      if (!seen.rst_n) begin
        abandon();
        cut_by_reset = 1;
        return;
      end
      if (++waited > TIMEOUT) begin
        fail($sformatf("AXI4-Lite write 0x%04h: no response in %0d cycles", address, TIMEOUT));
        abandon();
        return;
      end
    end while (!seen.bvalid);
    resp = seen.bresp;
    want.bready = 1'b0;
  endtask

  task automatic read(input logic [AW-1:0] address, output logic [DW-1:0] data, output logic [1:0] resp);
    int unsigned waited;
    want.araddr = address;
    want.arvalid = 1'b1;
    waited = 0;
    cut_by_reset = 0;
    data = 'x;
    resp = 2'bxx;
    do begin
      next_edge();
      if (!seen.rst_n) begin
        abandon();
        cut_by_reset = 1;
        return;
      end
      if (++waited > TIMEOUT) begin
        fail($sformatf("AXI4-Lite read 0x%04h: address not accepted in %0d cycles", address, TIMEOUT));
        abandon();
        return;
      end
    end while (!seen.arready);
    want.arvalid = 1'b0;
    read_cycle = seen.cycle;
    repeat (pick(resp_delay_max)) next_edge();
    want.rready = 1'b1;
    waited = 0;
    do begin
      next_edge();
      if (!seen.rst_n) begin
        abandon();
        cut_by_reset = 1;
        return;
      end
      if (++waited > TIMEOUT) begin
        fail($sformatf("AXI4-Lite read 0x%04h: no data in %0d cycles", address, TIMEOUT));
        abandon();
        return;
      end
    end while (!seen.rvalid);
    data = seen.rdata;
    resp = seen.rresp;
    want.rready = 1'b0;
  endtask

endmodule
