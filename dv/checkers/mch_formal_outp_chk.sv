// Channel estimator output pass: every bin and terminator leaves once, in order, within its bound
module mch_formal_outp_chk #(
    parameter integer STAGES = 8,
    parameter integer Y_W = 128
) (
    input logic clk,
    input logic rst_n,
    input logic cy_valid,
    input logic cy_ready,
    input logic [Y_W-1:0] cy_y,
    input logic term_ack,
    input logic out_valid,
    input logic out_ready,
    input logic [Y_W-1:0] out_y,
    input logic [STAGES-1:0] stage_valid
);

  typedef struct {
    logic [Y_W-1:0] y;
    int ready_cycles;
  } item_t;

  item_t items[$];
  wire take = cy_valid && cy_ready;
  wire leave = out_valid && out_ready;
  logic head_ok;
  logic ages_ok;

  // model of the items in flight, with the output-ready cycles each has seen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      items.delete();
    end else begin
      if (leave && items.size() != 0) begin
        void'(items.pop_front());
      end
      foreach (items[i]) begin
        if (out_ready) items[i].ready_cycles++;
      end
      if (take) begin
        items.push_back('{y: cy_y, ready_cycles: 0});
      end else if (term_ack) begin
        items.push_back('{y: '0, ready_cycles: 0});
      end
    end
  end

  always_comb begin
    head_ok = !leave || (items.size() != 0 && out_y == items[0].y);
    ages_ok = 1'b1;
    foreach (items[i]) begin
      if (items[i].ready_cycles >= STAGES) ages_ok = 1'b0;
    end
  end

  // one item enters a cycle, and the pipeline holds exactly the items in flight
  a_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !(take && term_ack));
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(stage_valid) == items.size());

  // the next item to leave is the oldest, with its Y unchanged
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_ok);

  // every item leaves no later than the STAGES-th cycle with the output ready
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ages_ok);

endmodule
