// Bound checker of the acquisition read-modify-write engine: pair timing, write buffer, scans
module mch_acq_pairram_chk (
    clk,
    rst_n,
    pr_restart,
    pr_req_valid,
    pr_req_odd,
    pr_req_start,
    pr_req_last,
    pr_out_valid,
    pr_scan_valid,
    req_read,
    ram_we,
    wpend_q,
    out_valid_q,
    out_odd_q,
    out_last_q
);

  input wire clk;
  input wire rst_n;
  input wire pr_restart;
  input wire pr_req_valid;
  input wire pr_req_odd;
  input wire pr_req_start;
  input wire pr_req_last;
  input wire pr_out_valid;
  input wire pr_scan_valid;
  input wire req_read;
  input wire ram_we;
  input wire wpend_q;
  input wire out_valid_q;
  input wire out_odd_q;
  input wire out_last_q;

  // parity of the last request, to see that pairs stay in step
  reg last_even;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_even <= 1'b0;
    else if (pr_restart) last_even <= 1'b0;
    else if (pr_req_valid) last_even <= !pr_req_odd;
  end

  // an even entry whose word is still to be written
  reg even_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) even_open <= 1'b0;
    else if (pr_restart) even_open <= 1'b0;
    else if (out_valid_q) even_open <= !out_odd_q && !out_last_q;
  end

  // every request returns its old entry three cycles later
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    pr_req_valid && !pr_restart ##1 !pr_restart [* 2] |=> pr_out_valid);

  a_no_spurious_out :
  assert property (@(posedge clk) disable iff (!rst_n) pr_out_valid |-> $past(pr_req_valid, 3));

  // an odd entry without a start follows its even partner
  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    pr_req_valid && pr_req_odd && !pr_req_start |-> last_even);

  // a completed pair never overwrites a write still waiting for its slot
  a_write_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid_q && (out_odd_q || out_last_q) && wpend_q |-> ram_we);

  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_we && req_read));

  // scans only run on a quiet engine, after every entry of the runs was written
  a_scan_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) pr_scan_valid |-> !pr_req_valid && !wpend_q);

  a_scan_written :
  assert property (@(posedge clk) disable iff (!rst_n) pr_scan_valid |-> !even_open && !out_valid_q);

endmodule
