// Burst controller: a DONE head's report shows within 14 cycles once the report register is empty,
// and decisions come only for an armed window or inside the abort guard
module mch_formal_ctrl_tail_chk #(
    parameter int CTX_NUM = 56,
    parameter int CTX_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [CTX_NUM-1:0] slot_done,
    input logic orderq_empty,
    input logic [CTX_W-1:0] order_head,
    input logic m_rpt_tvalid,
    input logic ctrl_dec_valid,
    input logic [CTX_NUM-1:0] slot_armed,
    input logic guard_idle
);

  localparam int ReportWait = 14;

  logic head_waits;
  assign head_waits = !orderq_empty && slot_done[order_head] && !m_rpt_tvalid;

  int report_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) report_wait <= 0;
    else report_wait <= head_waits ? report_wait + 1 : 0;
  end

  a_report_bound :
  assert property (@(posedge clk) disable iff (!rst_n) head_waits |-> report_wait < ReportWait)
  else $error("slot %0d DONE at the head for %0d cycles without its report", order_head, report_wait);

  // the decision rule that the report proof assumes
  a_decision_window :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_dec_valid |-> (|slot_armed) || !guard_idle)
  else $error("decision with no armed window and no abort guard running");

endmodule
