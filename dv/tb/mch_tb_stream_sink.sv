// AXI4-Stream sink under seeded random backpressure, checking each beat against an ordered expectation
module mch_tb_stream_sink #(
    parameter int    DW = 256,
    parameter int    UW = 8,
    parameter string NAME = "sink"
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic [DW-1:0] tdata,
    input  logic          tvalid,
    output logic          tready,
    input  logic          tlast,
    input  logic [UW-1:0] tuser
);

  import mch_tb_pkg::*;

  beat_t expected[$];
  beat_t received[$];

  int unsigned accepted = 0;
  int unsigned mismatches = 0;
  int unsigned ready_percent = 100;
  int unsigned stall_left = 0;
  int unsigned max_reported = 8;
  bit checking = 1;
  longint unsigned cycle = 0;
  longint unsigned last_cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial tready = 1'b0;

  // ready pattern, drawn per cycle from the simulator seed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
    end else if (stall_left > 0) begin
      stall_left <= stall_left - 1;
      tready <= 1'b0;
    end else begin
      tready <= ready_percent >= 100 ? 1'b1 : ($urandom_range(99) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && tvalid === 1'b1 && tready) begin
      beat_t got;
      got.data = tdata;
      got.last = tlast;
      got.user = tuser;
      got.mask = '1;
      got.check_side = 1;
      received.push_back(got);
      if (checking) compare(got);
      accepted++;
      last_cycle = cycle;
    end
  end

  function automatic void compare(beat_t got);
    beat_t want;
    string where;
    where = $sformatf("%s beat %0d", NAME, accepted);
    if (expected.size() == 0) begin
      report_mismatch($sformatf("%s: extra beat, data 0x%0h last %0d user 0x%0h", where, got.data, got.last, got.user));
      return;
    end
    want = expected.pop_front();
    check_count++;
    if ((got.data & want.mask) !== (want.data & want.mask))
      report_mismatch($sformatf("%s: data expected 0x%0h, observed 0x%0h%s", where, want.data, got.data,
                                NAME == "report" ? rpt_diff(want.data, got.data, want.mask) :
                                NAME == "LLR" ? {" (LLRs expected", llr_list(want.data), ", observed", llr_list(got.data), ")"} : ""));
    else if (want.check_side && (got.last !== want.last || got.user !== want.user))
      report_mismatch($sformatf("%s: last/user expected %0d/0x%0h, observed %0d/0x%0h", where, want.last, want.user,
                                got.last, got.user));
  endfunction

  function automatic void report_mismatch(string what);
    mismatches++;
    if (mismatches <= max_reported) fail(what);
    else error_count++;
  endfunction

  function automatic void expect_beat(logic [DW-1:0] data, logic last = 1'b0, logic [UW-1:0] user = '0,
                                      logic [DW-1:0] mask = '1, bit check_side = 1);
    beat_t want;
    want.data = data;
    want.mask = mask;
    want.last = last;
    want.user = user;
    want.check_side = check_side;
    expected.push_back(want);
  endfunction

  function automatic void clear();
    expected.delete();
    received.delete();
    accepted = 0;
    mismatches = 0;
  endfunction

  function automatic void check_done();
    if (expected.size() != 0)
      fail($sformatf("%s: %0d expected beats missing after %0d received", NAME, expected.size(), accepted));
  endfunction

  task automatic wait_beats(int unsigned count, int unsigned max_cycles, output bit arrived);
    int unsigned waited;
    waited = 0;
    while (accepted < count && waited < max_cycles) begin
      @(posedge clk);
      waited++;
    end
    arrived = accepted >= count;
  endtask

  task automatic stall(int unsigned cycles);
    stall_left = cycles;
  endtask

endmodule
