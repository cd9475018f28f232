// Burst controller properties for the prover, bound into mch_ctrl
module mch_formal_ctrl_props #(
    parameter integer CTX_NUM = 4,
    parameter integer CTX_W = 2,
    parameter integer QUEUE_AW = 3,
    parameter integer TAG_W = 16,
    parameter integer ARM_LAT = 6,
    parameter integer DESCQ_DEPTH = 8,
    parameter integer RECP_JOB = 5,
    parameter integer RECP_REPORT = 6
) (
    input wire clk,
    input wire rst_n,
    input wire s_desc_tvalid,
    input wire s_desc_tready,
    input wire [TAG_W-1:0] s_desc_tag,
    input wire m_rpt_tvalid,
    input wire m_rpt_tready,
    input wire [TAG_W-1:0] m_rpt_tag,
    input wire s_axil_awready,
    input wire s_axil_wready,
    input wire s_axil_arready,
    input wire s_axil_bvalid,
    input wire s_axil_rvalid,
    input wire ctrl_job_valid,
    input wire ctrl_job_ready,
    input wire [CTX_W-1:0] ctrl_job_ctx,
    input wire ctrl_arm_valid,
    input wire ctrl_abort_valid,
    input wire ctrl_rdone_valid,
    input wire [CTX_W-1:0] ctrl_rdone_ctx,
    input wire ctrl_odone_valid,
    input wire [CTX_W-1:0] ctrl_odone_ctx,
    input wire capture,
    input wire [CTX_W-1:0] free_idx,
    input wire enable,
    input wire descq_empty,
    input wire [QUEUE_AW:0] descq_level,
    input wire win_active_q,
    input wire guard_idle,
    input wire arm_done_valid,
    input wire [CTX_W-1:0] win_slot_q,
    input wire dec_hit,
    input wire rpt_accept,
    input wire [CTX_W-1:0] rpt_slot_q,
    input wire readq_empty,
    input wire [CTX_W-1:0] readq_head,
    input wire [CTX_NUM-1:0] slot_used,
    input wire [CTX_NUM-1:0] slot_armed,
    input wire [CTX_NUM-1:0] slot_bound,
    input wire [CTX_NUM-1:0] slot_done,
    input wire [CTX_NUM-1:0] rdone_q,
    input wire [CTX_NUM-1:0] odone_q,
    input wire orderq_empty,
    input wire [CTX_W-1:0] order_head,
    input wire rpt_read_done
);

  localparam integer COUNT_W = 6;

  reg init_q = 1'b1;
  integer k;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // environment
  reg [COUNT_W-1:0] desc_count_q;
  reg [COUNT_W-1:0] rpt_count_q;
  reg [CTX_NUM-1:0] odone_owed_q;
  wire desc_take = s_desc_tvalid & s_desc_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_count_q <= {COUNT_W{1'b0}};
      rpt_count_q  <= {COUNT_W{1'b0}};
      odone_owed_q <= {CTX_NUM{1'b0}};
    end else begin
      desc_count_q <= desc_count_q + {{(COUNT_W - 1) {1'b0}}, desc_take};
      rpt_count_q  <= rpt_count_q + {{(COUNT_W - 1) {1'b0}}, rpt_accept};
      for (k = 0; k < CTX_NUM; k = k + 1) begin
        if (ctrl_job_valid && ctrl_job_ready && ctrl_job_ctx == k) begin
          odone_owed_q[k] <= 1'b1;
        end else if (ctrl_odone_valid && ctrl_odone_ctx == k) begin
          odone_owed_q[k] <= 1'b0;
        end
      end
    end
  end

  // The rules of the units around the controller, and descriptor tags numbered in arrival
  // order so that the report order can be checked with a counter.
  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
    assume (s_desc_tag == {{(TAG_W - COUNT_W) {1'b0}}, desc_count_q});
    if (ctrl_rdone_valid) begin
      assume (!readq_empty && ctrl_rdone_ctx == readq_head);
    end
    if (ctrl_odone_valid) begin
      assume (odone_owed_q[ctrl_odone_ctx]);
    end
  end

  // history
  reg [ARM_LAT-1:0] capture_d;
  reg [ARM_LAT*CTX_W-1:0] capture_slot_d;
  reg [1:0] accept_d;
  reg ready_d;
  reg dec_hit_d;
  reg [CTX_NUM-1:0] used_d;
  reg [CTX_NUM-1:0] freed_d;
  reg [CTX_NUM-1:0] finish_d;
  reg rst_d;
  reg read_done_d;
  wire arm_ready = ~descq_empty & enable & ~win_active_q & guard_idle;

  always @(posedge clk) begin
    rst_d <= rst_n;
    capture_slot_d <= {capture_slot_d[(ARM_LAT-1)*CTX_W-1:0], free_idx};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_d <= {ARM_LAT{1'b0}};
      accept_d <= 2'b00;
      ready_d <= 1'b0;
      dec_hit_d <= 1'b0;
      read_done_d <= 1'b0;
      used_d <= {CTX_NUM{1'b0}};
      freed_d <= {CTX_NUM{1'b0}};
      finish_d <= {CTX_NUM{1'b0}};
    end else begin
      capture_d <= {capture_d[ARM_LAT-2:0], capture};
      accept_d <= {accept_d[0], rpt_accept};
      ready_d <= arm_ready;
      dec_hit_d <= dec_hit;
      read_done_d <= rpt_read_done;
      used_d <= slot_used;
      for (k = 0; k < CTX_NUM; k = k + 1) begin
        freed_d[k]  <= rpt_accept && rpt_slot_q == k;
        finish_d[k] <= slot_bound[k] && rdone_q[k] && odone_q[k];
      end
    end
  end

  // one window at a time
  wire [CTX_NUM-1:0] slot_window = slot_used & ~slot_bound & ~slot_done;
  wire window_single = (slot_window & (slot_window - 1'b1)) == {CTX_NUM{1'b0}};

  // in flight: queued descriptors plus used slots
  reg [COUNT_W-1:0] used_count;

  always @(*) begin
    used_count = {COUNT_W{1'b0}};
    for (k = 0; k < CTX_NUM; k = k + 1) begin
      used_count = used_count + {{(COUNT_W - 1) {1'b0}}, slot_used[k]};
    end
  end

`ifdef MCH_FORMAL_QUEUE_INVARIANTS
  // queue contents
  wire [CTX_W:0] orderq_level = u_report.u_orderq.level_q;
  wire [CTX_W:0] jobq_level = u_jobq.level_q;
  wire [CTX_W:0] readq_level = u_readq.level_q;
  reg [CTX_NUM-1:0] in_orderq;
  reg [CTX_NUM-1:0] in_jobq;
  reg [CTX_NUM-1:0] in_readq;
  reg [CTX_W-1:0] entry;
  reg [CTX_W-1:0] entry_index;
  reg orderq_ok;
  reg jobq_ok;
  reg readq_ok;
  reg pend_ok;
  reg [COUNT_W-1:0] pend_count;
  integer q;

  always @(*) begin
    in_orderq = {CTX_NUM{1'b0}};
    in_jobq = {CTX_NUM{1'b0}};
    in_readq = {CTX_NUM{1'b0}};
    orderq_ok = 1'b1;
    jobq_ok = 1'b1;
    readq_ok = 1'b1;
    for (q = 0; q < CTX_NUM; q = q + 1) begin
      if (q < orderq_level) begin
        entry_index = u_report.u_orderq.rd_ptr_q + q[CTX_W-1:0];
        entry = u_report.u_orderq.fifo_mem[entry_index];
        orderq_ok = orderq_ok && slot_used[entry] && !in_orderq[entry] &&
            !(m_rpt_tvalid && entry == rpt_slot_q);
        in_orderq[entry] = 1'b1;
      end
      if (q < jobq_level) begin
        entry_index = u_jobq.rd_ptr_q + q[CTX_W-1:0];
        entry = u_jobq.fifo_mem[entry_index];
        jobq_ok = jobq_ok && slot_bound[entry] && !rdone_q[entry] && !in_jobq[entry] &&
            !odone_q[entry] && !odone_owed_q[entry] &&
            !(mch_ctrl.job_valid_q && entry == mch_ctrl.job_ctx_q);
        in_jobq[entry] = 1'b1;
      end
      if (q < readq_level) begin
        entry_index = u_readq.rd_ptr_q + q[CTX_W-1:0];
        entry = u_readq.fifo_mem[entry_index];
        readq_ok = readq_ok && slot_bound[entry] && !rdone_q[entry] && !in_readq[entry] &&
            !(mch_ctrl.job_valid_q && entry == mch_ctrl.job_ctx_q) && (odone_owed_q[entry] || odone_q[entry]);
        in_readq[entry] = 1'b1;
      end
    end
    readq_ok = readq_ok && ((in_readq & in_jobq) == {CTX_NUM{1'b0}});
    pend_ok = !mch_ctrl.job_valid_q ||
        (slot_bound[mch_ctrl.job_ctx_q] && !rdone_q[mch_ctrl.job_ctx_q] &&
         !odone_owed_q[mch_ctrl.job_ctx_q] && !odone_q[mch_ctrl.job_ctx_q]);
    pend_count = {COUNT_W{1'b0}};
    for (q = 0; q < CTX_NUM; q = q + 1) begin
      pend_count = pend_count + {{(COUNT_W - 1) {1'b0}}, slot_bound[q] && !rdone_q[q]};
      pend_ok = pend_ok && (!odone_owed_q[q] || (slot_bound[q] && !odone_q[q] && !in_jobq[q]));
    end
  end

  // record reads of the job and the report register, granted and not yet returned
  wire [2:0] job_flight = {
    u_ctx.valid_s3[RECP_JOB], u_ctx.grant_s2[RECP_JOB], u_ctx.grant_s1[RECP_JOB]
  };
  wire [2:0] rpt_flight = {
    u_ctx.valid_s3[RECP_REPORT], u_ctx.grant_s2[RECP_REPORT], u_ctx.grant_s1[RECP_REPORT]
  };
  wire job_read_ok = ((job_flight & (job_flight - 1'b1)) == 3'b000) &&
      (mch_ctrl.job_wait_q == (job_flight != 3'b000)) &&
      (!mch_ctrl.job_wait_q || (!mch_ctrl.job_valid_q && !mch_ctrl.job_req_q && jobq_level != 0)) &&
      (!mch_ctrl.job_req_q || (!mch_ctrl.job_valid_q && jobq_level != 0 &&
                               mch_ctrl.job_req_ctx_q == mch_ctrl.jobq_head));
  wire rpt_read_ok = ((rpt_flight & (rpt_flight - 1'b1)) == 3'b000) &&
      (u_report.rd_wait_q == (rpt_flight != 3'b000)) &&
      (!u_report.rd_wait_q || (!m_rpt_tvalid && !u_report.rd_req_q && !orderq_empty &&
                               slot_done[order_head])) &&
      (!u_report.rd_req_q || (!m_rpt_tvalid && !orderq_empty && u_report.rd_ctx_q == order_head &&
                              slot_done[order_head]));
`endif

`ifdef MCH_FORMAL_ORDER_INVARIANTS
  // Tags in flight, oldest first: the report register, the records of the slot-order queue's
  // slots, then the descriptor queue. A captured slot's record is written in the cycle after the
  // capture, so until then its tag is the one in the record store's write register.
  function [TAG_W-1:0] tag_of;
    input [COUNT_W-1:0] count;
    begin
      tag_of = {{(TAG_W - COUNT_W) {1'b0}}, count};
    end
  endfunction

  wire [COUNT_W-1:0] next_tag = rpt_count_q + {{(COUNT_W - 1) {1'b0}}, m_rpt_tvalid};
  reg [TAG_W-1:0] slot_tag[0:CTX_NUM-1];
  reg [CTX_W-1:0] order_index;
  reg [CTX_W-1:0] order_slot;
  reg [QUEUE_AW-1:0] desc_index;
  reg order_tags_ok;
  reg desc_tags_ok;
  integer t;

  always @(*) begin
    for (t = 0; t < CTX_NUM; t = t + 1) begin
      if (u_ctx.desc_write_s1 && u_ctx.write_slot_s1 == t) begin
        slot_tag[t] = u_ctx.desc_word_s1[TAG_W-1:0];
      end else begin
        slot_tag[t] = u_ctx.u_desc_ram.g_small.mem_array[t];
      end
    end
    order_tags_ok = 1'b1;
    order_slot = {CTX_W{1'b0}};
    for (t = 0; t < CTX_NUM; t = t + 1) begin
      if (t < u_report.u_orderq.level_q) begin
        order_index = u_report.u_orderq.rd_ptr_q + t[CTX_W-1:0];
        order_slot = u_report.u_orderq.fifo_mem[order_index];
        order_tags_ok = order_tags_ok && (slot_tag[order_slot] == tag_of(next_tag + t[COUNT_W-1:0]));
      end
    end
    desc_tags_ok = 1'b1;
    for (t = 0; t < DESCQ_DEPTH; t = t + 1) begin
      if (t < descq_level) begin
        desc_index = u_descq.rd_ptr_q + t[QUEUE_AW-1:0];
        desc_tags_ok = desc_tags_ok && (u_descq.fifo_mem[desc_index][TAG_W-1:0] ==
            tag_of(next_tag + {{(COUNT_W - CTX_W - 1) {1'b0}}, u_report.u_orderq.level_q} + t[COUNT_W-1:0]));
      end
    end
  end

  // the report's record read returns the oldest tag
  wire rpt_tag_ok = (!(|u_ctx.grant_s1) || !u_ctx.desc_write_s1) &&
      (!u_ctx.grant_s1[RECP_REPORT] || u_ctx.read_slot_s1 == order_head) &&
      (!u_ctx.grant_s2[RECP_REPORT] || u_ctx.u_desc_ram.g_small.rdata_s1 == tag_of(rpt_count_q)) &&
      (!u_ctx.valid_s3[RECP_REPORT] || u_ctx.u_desc_ram.g_small.rdata_s2 == tag_of(rpt_count_q)) &&
      (!m_rpt_tvalid || m_rpt_tag == tag_of(rpt_count_q));
`endif

  // checks
  always @(posedge clk) begin
    // nothing accepted or offered in reset
    if (!rst_n) begin
      assert (!s_desc_tready && !s_axil_awready && !s_axil_wready && !s_axil_arready && !m_rpt_tvalid
              && !ctrl_job_valid && !ctrl_arm_valid && !ctrl_abort_valid && !s_axil_bvalid && !s_axil_rvalid);
    end

    if (rst_n && !init_q) begin
      // nothing lost or duplicated, reports in descriptor order
      assert (desc_count_q - rpt_count_q == {{(COUNT_W - QUEUE_AW - 1) {1'b0}}, descq_level} + used_count);
      if (rpt_accept) begin
        assert (m_rpt_tag == {{(TAG_W - COUNT_W) {1'b0}}, rpt_count_q});
      end

      // slot ownership
      if (capture) begin
        assert (!slot_used[free_idx]);
      end
      if (rpt_accept) begin
        assert (slot_done[rpt_slot_q]);
      end
      assert (window_single);
      assert (slot_window == (win_active_q ? ({{(CTX_NUM - 1) {1'b0}}, 1'b1} << win_slot_q) :
                              {CTX_NUM{1'b0}}));
      if (ctrl_rdone_valid) begin
        assert (slot_bound[ctrl_rdone_ctx] && !rdone_q[ctrl_rdone_ctx]);
      end
    end

    if (rst_n && rst_d && !init_q) begin
      // a slot becomes free only through its own report's acceptance
      for (k = 0; k < CTX_NUM; k = k + 1) begin
        if (used_d[k] && !slot_used[k]) begin
          assert (freed_d[k]);
        end
        if (freed_d[k]) begin
          assert (!slot_used[k]);
        end
        if (finish_d[k]) begin
          assert (slot_done[k]);
        end
      end

`ifdef MCH_FORMAL_QUEUE_INVARIANTS
      // Strengthening invariants for induction, on the slot-order, job and read queues: the
      // order queue and the report register hold every used slot once, and the job queue, the
      // job register and the read queue hold every bound slot that is not yet read, once.
      assert (u_report.u_orderq.wr_ptr_q - u_report.u_orderq.rd_ptr_q == orderq_level[CTX_W-1:0]);
      assert (u_jobq.wr_ptr_q - u_jobq.rd_ptr_q == jobq_level[CTX_W-1:0]);
      assert (u_readq.wr_ptr_q - u_readq.rd_ptr_q == readq_level[CTX_W-1:0]);
      assert (orderq_level <= CTX_NUM && jobq_level <= CTX_NUM && readq_level <= CTX_NUM);
      assert (descq_level <= DESCQ_DEPTH);
      assert (((u_descq.wr_ptr_q >= u_descq.rd_ptr_q) ? u_descq.wr_ptr_q - u_descq.rd_ptr_q :
               u_descq.wr_ptr_q + DESCQ_DEPTH - u_descq.rd_ptr_q) ==
              ((descq_level == DESCQ_DEPTH) ? 0 : descq_level));
      assert (jobq_ok && readq_ok && orderq_ok && pend_ok);
      assert ((slot_window & (rdone_q | odone_q | odone_owed_q)) == {CTX_NUM{1'b0}});
      assert ({1'b0, orderq_level} + m_rpt_tvalid == used_count);
      assert (!m_rpt_tvalid || slot_done[rpt_slot_q]);
      assert (pend_count == {1'b0, jobq_level} + mch_ctrl.job_valid_q + {1'b0, readq_level});
      assert (job_read_ok);
      assert (rpt_read_ok);
`endif
`ifdef MCH_FORMAL_ORDER_INVARIANTS
      assert (order_tags_ok);
      assert (desc_tags_ok);
      assert (rpt_tag_ok);
`endif

      // commit cycle MCH_ARM_LAT cycles after capture
      assert (arm_done_valid == capture_d[ARM_LAT-1]);
      assert ((capture_d & (capture_d - 1'b1)) == {ARM_LAT{1'b0}});
      assert ((capture_d != {ARM_LAT{1'b0}}) ==
              (win_active_q && slot_window[win_slot_q] && !slot_armed[win_slot_q]));
      for (k = 0; k < ARM_LAT; k = k + 1) begin
        if (capture_d[k]) begin
          assert (capture_slot_d[k*CTX_W+:CTX_W] == win_slot_q);
        end
      end
      if (capture_d[ARM_LAT-1]) begin
        assert (win_slot_q == capture_slot_d[(ARM_LAT-1)*CTX_W+:CTX_W]);
        assert (slot_window[win_slot_q] && !slot_armed[win_slot_q]);
      end

      // a counted decision closes the window at once
      if (dec_hit_d) begin
        assert (!win_active_q);
      end

      // the oldest slot's report shows in the cycle after its record read returns
      if (read_done_d) begin
        assert (m_rpt_tvalid);
      end

      // a freed slot is taken by the second cycle after the acceptance
      if (accept_d[1] && ready_d && arm_ready) begin
        assert (capture);
      end
    end
  end

endmodule
