// Burst controller: queues, slot ownership, report order, reset and cycle bounds
module mch_formal_ctrl_chk #(
    parameter integer CTX_NUM = 16,
    parameter integer CTX_W = 4,
    parameter integer QUEUE_AW = 3,
    parameter integer TAG_W = 16,
    parameter integer ARM_LAT = 6
) (
    input logic clk,
    input logic rst_n,
    input logic s_desc_tvalid,
    input logic s_desc_tready,
    input logic [TAG_W-1:0] s_desc_tag,
    input logic m_rpt_tvalid,
    input logic m_rpt_tready,
    input logic [TAG_W-1:0] m_rpt_tag,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_rvalid,
    input logic ctrl_job_valid,
    input logic ctrl_job_ready,
    input logic [CTX_W-1:0] ctrl_job_ctx,
    input logic ctrl_arm_valid,
    input logic ctrl_abort_valid,
    input logic ctrl_rdone_valid,
    input logic [CTX_W-1:0] ctrl_rdone_ctx,
    input logic ctrl_odone_valid,
    input logic [CTX_W-1:0] ctrl_odone_ctx,
    input logic capture,
    input logic [CTX_W-1:0] free_idx,
    input logic enable,
    input logic descq_empty,
    input logic [QUEUE_AW:0] descq_level,
    input logic win_active_q,
    input logic guard_idle,
    input logic arm_done_valid,
    input logic [CTX_W-1:0] win_slot_q,
    input logic dec_hit,
    input logic rpt_accept,
    input logic [CTX_W-1:0] rpt_slot_q,
    input logic readq_empty,
    input logic [CTX_W-1:0] readq_head,
    input logic [CTX_NUM-1:0] slot_used,
    input logic [CTX_NUM-1:0] slot_armed,
    input logic [CTX_NUM-1:0] slot_bound,
    input logic [CTX_NUM-1:0] slot_done,
    input logic [CTX_NUM-1:0] rdone_q,
    input logic [CTX_NUM-1:0] odone_q,
    input logic orderq_empty,
    input logic [CTX_W-1:0] order_head,
    input logic rpt_read_done
);

  localparam integer COUNT_W = 7;
  localparam integer TAGS = 1 << (COUNT_W - 1);

  // descriptors and reports in flight
  logic [COUNT_W-1:0] desc_count_q;
  logic [COUNT_W-1:0] rpt_count_q;
  logic [TAG_W-1:0] tag_model_q[TAGS];
  logic [CTX_NUM-1:0] odone_owed_q;
  wire desc_take = s_desc_tvalid & s_desc_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_count_q <= '0;
      rpt_count_q  <= '0;
      odone_owed_q <= '0;
    end else begin
      desc_count_q <= desc_count_q + COUNT_W'(desc_take);
      rpt_count_q  <= rpt_count_q + COUNT_W'(rpt_accept);
      for (int k = 0; k < CTX_NUM; k++) begin
        if (ctrl_job_valid && ctrl_job_ready && ctrl_job_ctx == k) begin
          odone_owed_q[k] <= 1'b1;
        end else if (ctrl_odone_valid && ctrl_odone_ctx == k) begin
          odone_owed_q[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && desc_take) begin
      tag_model_q[desc_count_q[COUNT_W-2:0]] <= s_desc_tag;
    end
  end

  // history
  logic [ARM_LAT-1:0] capture_d;
  logic [ARM_LAT*CTX_W-1:0] capture_slot_d;
  logic [1:0] accept_d;
  logic ready_d;
  wire arm_ready = ~descq_empty & enable & ~win_active_q & guard_idle;

  always_ff @(posedge clk) begin
    capture_slot_d <= {capture_slot_d[(ARM_LAT-1)*CTX_W-1:0], free_idx};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_d <= '0;
      accept_d  <= '0;
      ready_d   <= 1'b0;
    end else begin
      capture_d <= {capture_d[ARM_LAT-2:0], capture};
      accept_d  <= {accept_d[0], rpt_accept};
      ready_d   <= arm_ready;
    end
  end

  wire [CTX_NUM-1:0] slot_window = slot_used & ~slot_bound & ~slot_done;
  logic [COUNT_W-1:0] used_count;

  always_comb begin
    used_count = '0;
    for (int k = 0; k < CTX_NUM; k++) begin
      used_count += COUNT_W'(slot_used[k]);
    end
  end

  // rules of the units around the controller
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_rdone_valid |-> !readq_empty && ctrl_rdone_ctx == readq_head);
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_odone_valid |-> odone_owed_q[ctrl_odone_ctx]);

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // nothing accepted or offered in reset
  assert property (@(posedge clk)
      !rst_n && reset_applied |-> !s_desc_tready && !s_axil_awready && !s_axil_wready && !s_axil_arready && !m_rpt_tvalid
      && !ctrl_job_valid && !ctrl_arm_valid && !ctrl_abort_valid && !s_axil_bvalid && !s_axil_rvalid);

  // nothing lost or duplicated, reports in descriptor order
  assert property (@(posedge clk) disable iff (!rst_n)
      COUNT_W'(desc_count_q - rpt_count_q) == COUNT_W'(descq_level) + used_count);
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_accept |-> m_rpt_tag == tag_model_q[rpt_count_q[COUNT_W-2:0]]);

  // slot ownership
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> !slot_used[free_idx]);
  assert property (@(posedge clk) disable iff (!rst_n) rpt_accept |-> slot_done[rpt_slot_q]);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_window));
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_rdone_valid |-> slot_bound[ctrl_rdone_ctx] && !rdone_q[ctrl_rdone_ctx]);

  for (genvar k = 0; k < CTX_NUM; k++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_used[k] && !(rpt_accept && rpt_slot_q == k) |=> slot_used[k]);
    assert property (@(posedge clk) disable iff (!rst_n) rpt_accept && rpt_slot_q == k |=> !slot_used[k]);
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_bound[k] && rdone_q[k] && odone_q[k] |=> slot_done[k]);
  end

  // commit cycle, window close, arming after a report
  assert property (@(posedge clk) disable iff (!rst_n) arm_done_valid == capture_d[ARM_LAT-1]);
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_d[ARM_LAT-1] |-> win_slot_q == capture_slot_d[(ARM_LAT-1)*CTX_W+:CTX_W]
      && slot_window[win_slot_q] && !slot_armed[win_slot_q]);
  assert property (@(posedge clk) disable iff (!rst_n) dec_hit |=> !win_active_q);
  assert property (@(posedge clk) disable iff (!rst_n) accept_d[1] && ready_d && arm_ready |-> capture);

  // The oldest slot's report is built from its record read: it shows in the cycle after the read
  // returns, and at most REPORT_WAIT cycles after the slot is DONE with the report register empty.
  localparam int REPORT_WAIT = 14;
  int head_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_wait <= 0;
    else head_wait <= (!orderq_empty && slot_done[order_head] && !m_rpt_tvalid) ? head_wait + 1 : 0;
  end
  assert property (@(posedge clk) disable iff (!rst_n) rpt_read_done |=> m_rpt_tvalid);
  assert property (@(posedge clk) disable iff (!rst_n) head_wait <= REPORT_WAIT);

endmodule
