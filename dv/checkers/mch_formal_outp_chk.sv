// Channel estimator output pass: every bin and terminator leaves once, in order, and within its bound
// once the hold queue has released it
module mch_formal_outp_chk #(
    parameter integer MAX_AGE = 77,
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
    input logic [7:0] in_flight,
    input logic [7:0] waiting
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

  // model of the items in flight, with the output-ready cycles each has seen since its release; the
  // newest `waiting` items are still in the taking stages or held for the next pilot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      items.delete();
    end else begin
      if (leave && items.size() != 0) begin
        void'(items.pop_front());
      end
      foreach (items[i]) begin
        if (out_ready && (i < int'(items.size()) - int'(waiting))) items[i].ready_cycles++;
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
      if (items[i].ready_cycles >= MAX_AGE) ages_ok = 1'b0;
    end
  end

  // nothing is taken or offered in reset
  a_reset :
  assert property (@(posedge clk) !rst_n |-> !cy_ready && !term_ack && !out_valid);

  // one item enters a cycle, and the unit holds exactly the items in flight
  a_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !(take && term_ack));
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) int'(in_flight) == items.size());

  // the next item to leave is the oldest, with its Y unchanged
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_ok);

  // a released item leaves by the MAX_AGE-th output-ready cycle: the queue's depth, the read
  // pipeline's start-up and the release stages
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ages_ok);

endmodule
