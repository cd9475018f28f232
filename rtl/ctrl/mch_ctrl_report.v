// Report side of the burst controller: per-slot results, the slot-order queue and the report
// register. The head of the slot-order queue is reported once its slot is done, so reports leave
// in descriptor order whatever order the bursts finish in. The head's record is read from the
// record store first, and the report is built in the cycle it arrives.
module mch_ctrl_report (
    clk,
    rst_n,
    rpt_capture,
    rpt_capture_slot,
    rpt_g_hit,
    rpt_g_ctx,
    rpt_g,
    rpt_chres_hit,
    rpt_chres_ctx,
    rpt_chres_fine,
    rpt_chres_nv,
    rpt_trres_hit,
    rpt_trres_ctx,
    rpt_trres_slips,
    rpt_trres_stuffs,
    rpt_odone_hit,
    rpt_odone_ctx,
    rpt_odone_nsym,
    rpt_slot_done,
    rpt_status,
    rpt_flags,
    rpt_bound,
    rpt_rd_req,
    rpt_rd_ctx,
    rpt_rd_grant,
    rpt_rd_valid,
    rpt_rd_data,
    rpt_accept,
    rpt_slot,
    m_rpt_tdata,
    m_rpt_tvalid,
    m_rpt_tready
);

  `include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire rpt_capture;
  input wire [MCH_CTX_W-1:0] rpt_capture_slot;
  input wire rpt_g_hit;
  input wire [MCH_CTX_W-1:0] rpt_g_ctx;
  input wire [MCH_G_W-1:0] rpt_g;
  input wire rpt_chres_hit;
  input wire [MCH_CTX_W-1:0] rpt_chres_ctx;
  input wire [MCH_FINE_W-1:0] rpt_chres_fine;
  input wire [MCH_CHAINS*MCH_NV_W-1:0] rpt_chres_nv;
  input wire rpt_trres_hit;
  input wire [MCH_CTX_W-1:0] rpt_trres_ctx;
  input wire [MCH_RPT_COUNT_W-1:0] rpt_trres_slips;
  input wire [MCH_RPT_COUNT_W-1:0] rpt_trres_stuffs;
  input wire rpt_odone_hit;
  input wire [MCH_CTX_W-1:0] rpt_odone_ctx;
  input wire [MCH_SYM_W-1:0] rpt_odone_nsym;
  input wire [MCH_CTX_NUM-1:0] rpt_slot_done;
  input wire [MCH_CTX_NUM*MCH_STATUS_W-1:0] rpt_status;
  input wire [MCH_CTX_NUM*MCH_FLAGS_W-1:0] rpt_flags;
  input wire [MCH_CTX_NUM-1:0] rpt_bound;
  output wire rpt_rd_req;
  output wire [MCH_CTX_W-1:0] rpt_rd_ctx;
  input wire rpt_rd_grant;
  input wire rpt_rd_valid;
  input wire [MCH_CTX_REC_W-1:0] rpt_rd_data;
  output wire rpt_accept;
  output wire [MCH_CTX_W-1:0] rpt_slot;
  output wire [MCH_RPT_W-1:0] m_rpt_tdata;
  output wire m_rpt_tvalid;
  input wire m_rpt_tready;

  integer k;

  reg rpt_valid_q;
  reg [MCH_CTX_W-1:0] rpt_slot_q;
  reg [MCH_RPT_W-1:0] rpt_data_q;
  reg [MCH_G_W-1:0] g_q[0:MCH_CTX_NUM-1];
  reg [MCH_FINE_W-1:0] fine_q[0:MCH_CTX_NUM-1];
  reg [MCH_CHAINS*MCH_NV_W-1:0] nv_q[0:MCH_CTX_NUM-1];
  reg [MCH_RPT_COUNT_W-1:0] slips_q[0:MCH_CTX_NUM-1];
  reg [MCH_RPT_COUNT_W-1:0] stuffs_q[0:MCH_CTX_NUM-1];
  reg [MCH_SYM_W-1:0] nsym_q[0:MCH_CTX_NUM-1];

  // result data
  always @(posedge clk) begin
    for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
      if (rpt_capture & (rpt_capture_slot == k[MCH_CTX_W-1:0])) begin
        g_q[k] <= {MCH_G_W{1'b0}};
        fine_q[k] <= {MCH_FINE_W{1'b0}};
        nv_q[k] <= {(MCH_CHAINS * MCH_NV_W) {1'b0}};
        slips_q[k] <= {MCH_RPT_COUNT_W{1'b0}};
        stuffs_q[k] <= {MCH_RPT_COUNT_W{1'b0}};
        nsym_q[k] <= {MCH_SYM_W{1'b0}};
      end else begin
        if (rpt_g_hit & (rpt_g_ctx == k[MCH_CTX_W-1:0])) begin
          g_q[k] <= rpt_g;
        end
        if (rpt_chres_hit & (rpt_chres_ctx == k[MCH_CTX_W-1:0])) begin
          fine_q[k] <= rpt_chres_fine;
          nv_q[k]   <= rpt_chres_nv;
        end
        if (rpt_trres_hit & (rpt_trres_ctx == k[MCH_CTX_W-1:0])) begin
          slips_q[k]  <= rpt_trres_slips;
          stuffs_q[k] <= rpt_trres_stuffs;
        end
        if (rpt_odone_hit & (rpt_odone_ctx == k[MCH_CTX_W-1:0])) begin
          nsym_q[k] <= rpt_odone_nsym;
        end
      end
    end
  end

  // slot order and reports
  wire orderq_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Full and level are observed by the bound checker only.
  wire orderq_full;
  wire [MCH_CTX_W:0] orderq_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MCH_CTX_W-1:0] order_head;

  // Record read of the head, asked while the report register is empty. The request is registered
  // to keep the head's slot search off the arbiter's path, and it falls after its grant.
  reg rd_req_q;
  reg [MCH_CTX_W-1:0] rd_ctx_q;
  reg rd_wait_q;

  // The order queue holds slot numbers only. The slot vectors are padded to
  // every ctx code, and the reads of the per-slot registers are guarded, so
  // that every read by the head is provably in range.
  localparam integer LastSlot = MCH_CTX_NUM - 1;
  localparam [MCH_CTX_W-1:0] LAST_SLOT = LastSlot[MCH_CTX_W-1:0];
  localparam integer PadSlots = MCH_CTX_CODES - MCH_CTX_NUM;

  wire [MCH_CTX_CODES-1:0] done_of_ctx = {{PadSlots{1'b0}}, rpt_slot_done};
  wire [MCH_CTX_CODES-1:0] bound_of_ctx = {{PadSlots{1'b0}}, rpt_bound};
  wire [MCH_CTX_CODES*MCH_STATUS_W-1:0] status_of_ctx = {
    {(PadSlots * MCH_STATUS_W) {1'b0}}, rpt_status
  };
  wire [MCH_CTX_CODES*MCH_FLAGS_W-1:0] flags_of_ctx = {
    {(PadSlots * MCH_FLAGS_W) {1'b0}}, rpt_flags
  };
  wire [MCH_G_W-1:0] head_g = (order_head > LAST_SLOT) ? {MCH_G_W{1'b0}} : g_q[order_head];
  wire [MCH_FINE_W-1:0] head_fine = (order_head > LAST_SLOT) ? {MCH_FINE_W{1'b0}} : fine_q[order_head];
  wire [MCH_SYM_W-1:0] head_nsym = (order_head > LAST_SLOT) ? {MCH_SYM_W{1'b0}} : nsym_q[order_head];
  wire [MCH_RPT_COUNT_W-1:0] head_slips = (order_head > LAST_SLOT) ?
      {MCH_RPT_COUNT_W{1'b0}} : slips_q[order_head];
  wire [MCH_RPT_COUNT_W-1:0] head_stuffs = (order_head > LAST_SLOT) ?
      {MCH_RPT_COUNT_W{1'b0}} : stuffs_q[order_head];
  wire [MCH_CHAINS*MCH_NV_W-1:0] head_nv = (order_head > LAST_SLOT) ?
      {(MCH_CHAINS * MCH_NV_W) {1'b0}} : nv_q[order_head];

  wire rpt_load = rpt_rd_valid;
  wire rd_want = ~orderq_empty & done_of_ctx[order_head] & ~rpt_valid_q & ~rd_wait_q;
  assign rpt_rd_req = rd_req_q;
  assign rpt_rd_ctx = rd_ctx_q;
  assign rpt_accept = rpt_valid_q & m_rpt_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_q  <= 1'b0;
      rd_ctx_q  <= {MCH_CTX_W{1'b0}};
      rd_wait_q <= 1'b0;
    end else begin
      rd_req_q <= rd_want & ~rpt_rd_grant;
      rd_ctx_q <= order_head;
      if (rpt_rd_grant) begin
        rd_wait_q <= 1'b1;
      end else if (rpt_rd_valid) begin
        rd_wait_q <= 1'b0;
      end
    end
  end

  assign rpt_slot = rpt_slot_q;

  mch_ctrl_fifo #(
      .WIDTH(MCH_CTX_W),
      .DEPTH(MCH_CTX_NUM),
      .AW(MCH_CTX_W)
  ) u_orderq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(rpt_capture),
      .fifo_push_data(rpt_capture_slot),
      .fifo_pop(rpt_load),
      .fifo_head(order_head),
      .fifo_empty(orderq_empty),
      .fifo_full(orderq_full),
      .fifo_level(orderq_level)
  );

  // Only the report's fields are taken from the record.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_CTX_REC_W-1:0] head_rec = rpt_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MCH_STATUS_W-1:0] head_status = status_of_ctx[order_head*MCH_STATUS_W+:MCH_STATUS_W];
  wire head_bound = bound_of_ctx[order_head];
  wire head_timeout = ~head_bound & (head_status == MCH_STATUS_TIMEOUT);

  reg [MCH_RPT_W-1:0] rpt_build;

  always @(*) begin
    rpt_build = {MCH_RPT_W{1'b0}};
    rpt_build[MCH_RPT_TAG_LSB+:MCH_DESC_TAG_W] = head_rec[MCH_CTX_DESC_LSB+MCH_DESC_TAG_LSB+:MCH_DESC_TAG_W];
    rpt_build[MCH_RPT_STATUS_LSB+:MCH_STATUS_W] = head_status;
    if (head_bound | head_timeout) begin
      rpt_build[MCH_RPT_PEAK_LSB+:MCH_PEAK_W] = head_rec[MCH_BIND_PEAK_LSB+:MCH_PEAK_W];
    end
    if (head_bound) begin
      rpt_build[MCH_RPT_CTX_LSB+:MCH_CTX_W] = order_head;
      rpt_build[MCH_RPT_FLAGS_LSB+:MCH_FLAGS_W] = flags_of_ctx[order_head*MCH_FLAGS_W+:MCH_FLAGS_W];
      rpt_build[MCH_RPT_G_LSB+:MCH_G_W] = head_g;
      rpt_build[MCH_RPT_TIMING_LSB+:MCH_TIME_W] = head_rec[MCH_BIND_TIMING_LSB+:MCH_TIME_W];
      rpt_build[MCH_RPT_FRAC_LSB+:MCH_FRAC_W] = head_rec[MCH_BIND_FRAC_LSB+:MCH_FRAC_W];
      rpt_build[MCH_RPT_FINE_LSB+:MCH_FINE_W] = head_fine;
      rpt_build[MCH_RPT_NSYM_LSB+:MCH_SYM_W] = head_nsym;
      rpt_build[MCH_RPT_SLIPS_LSB+:MCH_RPT_COUNT_W] = head_slips;
      rpt_build[MCH_RPT_STUFFS_LSB+:MCH_RPT_COUNT_W] = head_stuffs;
      rpt_build[MCH_RPT_NV_LSB+:MCH_CHAINS*MCH_NV_W] = head_nv;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_valid_q <= 1'b0;
      rpt_slot_q  <= {MCH_CTX_W{1'b0}};
    end else begin
      rpt_valid_q <= rpt_load | (rpt_valid_q & ~m_rpt_tready);
      if (rpt_load) begin
        rpt_slot_q <= order_head;
      end
    end
  end

  always @(posedge clk) begin
    if (rpt_load) begin
      rpt_data_q <= rpt_build;
    end
  end

  assign m_rpt_tvalid = rpt_valid_q;
  assign m_rpt_tdata  = rpt_data_q;

endmodule
