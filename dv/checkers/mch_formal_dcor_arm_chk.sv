// Double correlator from arming to its pass: waiting for the first beat within 22 cycles of the
// arming when the record store grants within 9, and no beat of the window dropped
module mch_formal_dcor_arm_chk (
    input logic clk,
    input logic rst_n,
    input logic arm,
    input logic abort_hit,
    input logic [3:0] state,
    input logic rec_req,
    input logic rec_grant,
    input logic beat_valid,
    input logic beat_first,
    input logic beat_take,
    input logic pass_done
);

  localparam logic [3:0] StIdle = 4'd0;
  localparam logic [3:0] StArm = 4'd1;
  localparam logic [3:0] StSetup = 4'd2;
  localparam logic [3:0] StWait = 4'd3;
  localparam logic [3:0] StStream = 4'd4;
  localparam logic [3:0] StPrep = 4'd5;
  localparam int GrantMost = 9;
  localparam int WaitBy = 22;

  int arm_age;
  int req_age;
  logic grant_ok;
  int armings = 0;
  int worst_wait = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_age <= 0;
      req_age <= 0;
      grant_ok <= 1'b1;
    end else begin
      arm_age <= arm ? 1 : arm_age + 1;
      req_age <= (rec_req && !rec_grant) ? req_age + 1 : 0;
      if (arm) grant_ok <= 1'b1;
      else if (rec_req && req_age > GrantMost) grant_ok <= 1'b0;
    end
  end

  // the counts run across resets
  always_ff @(posedge clk) begin
    if (rst_n && arm) armings <= armings + 1;
    if (rst_n && state == StSetup && arm_age + 1 > worst_wait) worst_wait <= arm_age + 1;
  end

  final begin
    $display("dcor: armings %0d, longest arming to first-beat wait %0d", armings, worst_wait);
  end

  a_ready_for_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == StArm || state == StSetup) && grant_ok |-> arm_age < WaitBy);

  a_first_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == StWait && beat_valid && beat_first |-> beat_take);

  a_wait_leaves_on_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == StWait && !arm && !abort_hit |=>
        state == ($past(beat_valid && beat_first) ? StStream : StWait));

  a_stream_takes_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == StStream && beat_valid |-> beat_take);

  a_stream_until_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == StStream && !arm && !abort_hit |=> state == ($past(pass_done) ? StPrep : StStream));

endmodule
