// Bound checker of the burst controller: handshakes, slot use and report order
module mch_ctrl_chk (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [15:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [15:0] s_axil_araddr,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_desc_tvalid,
    input logic s_desc_tready,
    input logic [255:0] s_desc_tdata,
    input logic m_rpt_tvalid,
    input logic m_rpt_tready,
    input logic [255:0] m_rpt_tdata,
    input logic ctrl_job_valid,
    input logic ctrl_job_ready,
    input logic [7:0] ctrl_job_ctx,
    input logic [63:0] ctrl_job_start,
    input logic ctrl_arm_valid,
    input logic [7:0] ctrl_arm_ctx,
    input logic [63:0] ctrl_arm_open,
    input logic ctrl_arm_late,
    input logic [15:0] ctrl_arm_lead,
    input logic [63:0] arm_time,
    input logic capture,
    input logic [7:0] free_idx,
    input logic [255:0] descq_head,
    input logic [63:0] slot_used,
    input logic [63:0] slot_armed,
    input logic [63:0] slot_bound,
    input logic [63:0] slot_done,
    input logic [63:0] slot_live,
    input logic win_active_q,
    input logic hold_bind_valid,
    input logic [7:0] hold_bind_slot,
    input logic [63:0] hold_clear,
    input logic [7:0] rec_req,
    input logic [63:0] rec_ctx,
    input logic [7:0] rec_grant,
    input logic [7:0] rec_valid,
    input logic rec_dec_valid,
    input logic [63:0] slot_check
);

  `include "mch_all.vh"
  `include "mch_ctrl.vh"

  // The hold's end time is written three cycles after the binding without a cancel, because
  // nothing can clear a slot in the cycles after it was bound. The bound slots are tracked here
  // rather than in a property local variable, which not every simulator takes across a repeat.
  logic [2:0] bind_age;
  logic [7:0] bind_slot[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_age <= '0;
    end else begin
      bind_age <= {bind_age[1:0], hold_bind_valid};
    end
  end

  always_ff @(posedge clk) begin
    bind_slot[0] <= hold_bind_slot;
    bind_slot[1] <= bind_slot[0];
    bind_slot[2] <= bind_slot[1];
  end

  for (genvar i = 0; i < 3; i++) begin : g_bound_slot
    assert property (@(posedge clk) disable iff (!rst_n) bind_age[i] |-> !hold_clear[bind_slot[i]]);
  end

  // AXI4-Lite responses hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // AXI4-Lite requests from the master hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // streams hold valid and data until ready
  assert property (@(posedge clk) disable iff (!rst_n)
      s_desc_tvalid && !s_desc_tready |=> s_desc_tvalid && $stable(
      s_desc_tdata
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rpt_tvalid && !m_rpt_tready |=> m_rpt_tvalid && $stable(
      m_rpt_tdata
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_job_valid && !ctrl_job_ready |=> ctrl_job_valid && $stable(
      ctrl_job_ctx
  ) && $stable(
      ctrl_job_start
  ));

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // nothing is accepted or offered in reset
  assert property (@(posedge clk)
      !rst_n && reset_applied |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_desc_tready);
  assert property (@(posedge clk)
      !rst_n && reset_applied |-> !s_axil_bvalid && !s_axil_rvalid && !m_rpt_tvalid && !ctrl_job_valid && !ctrl_arm_valid);

  // a slot is taken only when free, and armed only from its check state
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> !slot_used[free_idx]);
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_arm_valid |-> slot_live[ctrl_arm_ctx] && !slot_armed[ctrl_arm_ctx] && !slot_bound[ctrl_arm_ctx]);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_armed));
  assert property (@(posedge clk) disable iff (!rst_n) (|slot_armed) |-> win_active_q);
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_job_valid |-> slot_bound[ctrl_job_ctx]);

  // Opening time and lead of each arming, from the descriptor and the arm time taken at its
  // capture. Only one descriptor is checked at a time, so the capture's fields stay valid.
  localparam int LeadMax = (1 << MCH_ARM_LEAD_W) - 1;
  logic [63:0] cap_start;
  logic [63:0] cap_sym;

  always_ff @(posedge clk) begin
    if (capture) begin
      cap_start <= descq_head[MCH_DESC_START_LSB+:MCH_TIME_W];
      cap_sym <= (64'd1 << descq_head[MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W])
          + 64'(descq_head[MCH_DESC_CP_LSB+:MCH_CP_W]);
    end
  end

  wire [63:0] arm_earliest = arm_time + cap_sym + 64'(MCH_WARMUP_EXTRA);
  wire arm_late_want = arm_earliest > cap_start;
  wire [63:0] arm_open_want = arm_late_want ? arm_earliest : cap_start;
  wire [63:0] arm_gap = arm_open_want - arm_earliest;
  wire [15:0] arm_lead_want = (arm_gap > 64'(LeadMax)) ? 16'(LeadMax) : 16'(arm_gap);

  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_arm_valid |-> ctrl_arm_late == arm_late_want && ctrl_arm_open == arm_open_want)
  else $error("ctrl: arming %0d late %0b open %0d, not from start and T + N + CP + %0d",
              ctrl_arm_ctx, ctrl_arm_late, ctrl_arm_open, MCH_WARMUP_EXTRA);
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_arm_valid && ctrl_arm_late |-> ctrl_arm_lead == '0)
  else $error("ctrl: late arming with lead %0d", ctrl_arm_lead);
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_arm_valid |-> ctrl_arm_lead == arm_lead_want)
  else $error("ctrl: arming lead %0d, expected %0d", ctrl_arm_lead, arm_lead_want);

  // a report without a burst carries no flags
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rpt_tvalid && m_rpt_tdata[MCH_RPT_STATUS_LSB+:MCH_STATUS_W] inside
      {MCH_STATUS_TIMEOUT, MCH_STATUS_INVALID, MCH_STATUS_LATE}
      |-> m_rpt_tdata[MCH_RPT_FLAGS_LSB+:MCH_FLAGS_W] == '0);

  // record port: one grant at a time, none in a write cycle, each answered MCH_REC_LAT cycles later
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rec_grant))
  else $error("record port: more than one grant in a cycle");
  assert property (@(posedge clk) disable iff (!rst_n) (capture || rec_dec_valid) |-> rec_grant == '0)
  else $error("record port: grant in a write cycle");
  assert property (@(posedge clk) disable iff (!rst_n) (rec_grant & ~rec_req) == '0)
  else $error("record port: grant without a request");

  logic [7:0] grant_pipe[MCH_REC_LAT];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (grant_pipe[i]) grant_pipe[i] <= '0;
    end else begin
      grant_pipe[0] <= rec_grant;
      for (int i = 1; i < MCH_REC_LAT; i++) grant_pipe[i] <= grant_pipe[i-1];
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid == grant_pipe[MCH_REC_LAT-1])
  else $error("record port: response not %0d cycles after its grant", MCH_REC_LAT);

  // A request holds its slot until its grant and is granted within the bound. A slot with a
  // request outstanding is not captured again, and no slot is read while it is checked.
  int rec_wait[MCH_RECP_NUM];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (rec_wait[i]) rec_wait[i] <= 0;
    end else begin
      foreach (rec_wait[i]) rec_wait[i] <= (rec_req[i] && !rec_grant[i]) ? rec_wait[i] + 1 : 0;
    end
  end
  for (genvar r = 0; r < MCH_RECP_NUM; r++) begin : g_rec_reader
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_req[r] && !rec_grant[r] |=> rec_req[r] && $stable(rec_ctx[r*MCH_CTX_W+:MCH_CTX_W]))
    else $error("record port: reader %0d dropped its request or changed its slot", r);
    assert property (@(posedge clk) disable iff (!rst_n) rec_req[r] |-> rec_wait[r] <= MCH_REC_WAIT_MAX)
    else $error("record port: reader %0d waits past the bound", r);
    assert property (@(posedge clk) disable iff (!rst_n)
        capture && rec_req[r] |-> rec_ctx[r*MCH_CTX_W+:MCH_CTX_W] != free_idx[MCH_CTX_W-1:0])
    else $error("record port: slot %0d captured with reader %0d's request outstanding", free_idx, r);
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_grant[r] |-> !slot_check[rec_ctx[r*MCH_CTX_W+:MCH_CTX_W]])
    else $error("record port: reader %0d reads a slot under check", r);
  end

  // reports leave in the order their descriptors were taken
  logic [15:0] taken_tags[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_tags.delete();
    end else begin
      if (m_rpt_tvalid && m_rpt_tready) begin
        assert (taken_tags.size() > 0 && taken_tags[0] == m_rpt_tdata[15:0])
        else $error("report tag %0d out of descriptor order", m_rpt_tdata[15:0]);
        if (taken_tags.size() > 0) void'(taken_tags.pop_front());
      end
      if (capture) taken_tags.push_back(descq_head[15:0]);
    end
  end

endmodule
