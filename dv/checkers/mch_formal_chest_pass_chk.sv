// Channel pass timing: results exactly N + 136 cycles after the start, and the pass's
// snapshots-done notice ahead of them
module mch_formal_chest_pass_chk (
    input logic clk,
    input logic rst_n,
    input logic full_first,
    input logic full_last,
    input logic [3:0] rec_nlog2,
    input logic y_busy,
    input logic stored,
    input logic have_g,
    input logic [2:0] bstate,
    input logic [3:0] act_nlog2,
    input logic setup_done,
    input logic go,
    input logic res,
    input logic fine,
    input logic grid_release,
    input logic pass_write,
    input logic snap_block,
    input logic outp_sdone,
    input logic sdone_pend,
    input logic sdone_go,
    input logic [3:0] snap_queue,
    input logic [1:0] pass_phase
);

  localparam int PendMost = 20;
  // The age is 0 in the cycle after the first beat, so 256 beats end at age 254.
  localparam int WindowMin = 254;
  localparam int GoAfter = 136;
  localparam int GridAfter = 113;
  localparam int WriteMargin = 33;

  logic start_now;
  logic out_busy;
  int full_age;
  logic full_seen;
  logic running;
  int run;
  int pend_age;
  int busy_run;
  int runs = 0;
  int pend_worst = 0;
  int size;

  assign start_now = (bstate == 3'd0) && y_busy && stored && have_g && setup_done;
  assign out_busy = snap_block || outp_sdone;
  assign size = 1 << act_nlog2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_age <= 0;
      full_seen <= 1'b0;
      running <= 1'b0;
      run <= 0;
      pend_age <= 0;
      busy_run <= 0;
    end else begin
      full_age <= full_first ? 0 : full_age + 1;
      if (full_first) full_seen <= 1'b1;
      if (start_now) begin
        running <= 1'b1;
        run <= 1;
      end else if (go) begin
        running <= 1'b0;
        run <= 0;
      end else if (running) begin
        run <= run + 1;
      end
      pend_age <= sdone_pend ? pend_age + 1 : 0;
      busy_run <= out_busy ? busy_run + 1 : 0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && go) runs <= runs + 1;
    if (rst_n && sdone_pend && pend_age > pend_worst) pend_worst <= pend_age;
  end

  final begin
    $display("chest: channel passes checked %0d, longest wait of the pass's notice %0d", runs,
             pend_worst);
  end

  // rules of the neighbours, which the proof assumes (the rest of a window cut by a reset comes
  // without its first beat)
  a_record_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    full_first |-> rec_nlog2 >= 4'd8 && rec_nlog2 <= 4'd12);

  a_window_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    full_last |-> !full_first && (!full_seen || full_age >= WindowMin))
  else $error("FULL window last beat %0d cycles after its first (seen %0d)", full_age, full_seen);

  a_output_pass_gaps :
  assert property (@(posedge clk) disable iff (!rst_n) busy_run >= 3 |-> !out_busy);

  // sequence timing
  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bstate == 3'd0) && y_busy && stored && have_g |-> setup_done);

  a_results :
  assert property (@(posedge clk) disable iff (!rst_n) go == (running && run == size + GoAfter))
  else $error("channel pass results not %0d cycles after the start (run %0d)", size + GoAfter, run);

  a_results_together :
  assert property (@(posedge clk) disable iff (!rst_n) res == go && fine == go);

  a_grid_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    grid_release == (running && run == size + GridAfter));

  a_notice :
  assert property (@(posedge clk) disable iff (!rst_n)
    sdone_pend |-> pend_age <= PendMost && running && run >= size + GridAfter &&
        run < size + GoAfter);

  a_notice_after_snapshots :
  assert property (@(posedge clk) disable iff (!rst_n)
    sdone_go |-> snap_queue == 4'd0 && pass_phase == 2'd0);

  a_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_write |-> running && run + WriteMargin <= size + GoAfter);

endmodule
