// Output pass taking side: the Hr queue holds one value for every beat in the first stages whose
// pick is done, never overruns and is never read empty
module mch_chest_take_chk (
    clk,
    rst_n,
    stage_valid,
    pick_pending,
    hrq_push,
    hrq_pop,
    hrq_count
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  input wire clk;
  input wire rst_n;
  input wire [MCH_CHEST_HR_STAGE:0] stage_valid;
  input wire [MCH_CHEST_STORE_LAT-1:0] pick_pending;
  input wire hrq_push;
  input wire hrq_pop;
  input wire [MCH_CHEST_HRQ_AW:0] hrq_count;

  a_hrq_depth :
  assert property (@(posedge clk) disable iff (!rst_n) hrq_count <= MCH_CHEST_HRQ_DEPTH);

  a_hrq_no_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) hrq_pop |-> hrq_count != 0);

  // the beats in stages 0 to HR_STAGE are those queued and those still waiting for their pick
  a_hrq_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(stage_valid) == hrq_count + $countones(pick_pending));

  // a pick waits for a beat taken that many cycles ago, which is no further than that stage
  genvar depth;
  generate
    for (depth = 0; depth < MCH_CHEST_STORE_LAT; depth = depth + 1) begin : g_pick_order
      a_pick_order :
      assert property (@(posedge clk) disable iff (!rst_n)
        $countones(pick_pending[depth:0]) <= $countones(stage_valid[depth:0]));
    end
  endgenerate

endmodule
