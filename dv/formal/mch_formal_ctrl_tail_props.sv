// Burst controller report bound for the prover, bound into mch_ctrl: a DONE head's report shows
// within 14 cycles once the report register is empty
module mch_formal_ctrl_tail_props #(
    parameter integer CTX_NUM = 4,
    parameter integer CTX_W = 2,
    parameter integer READERS = 7,
    parameter integer UNIT_READERS = 5,
    parameter integer RECP_REPORT = 6
) (
    input wire clk,
    input wire rst_n,
    input wire capture,
    input wire ctrl_dec_valid,
    input wire guard_idle,
    input wire [CTX_NUM-1:0] slot_armed,
    input wire [CTX_NUM-1:0] slot_done,
    input wire [READERS-1:0] rd_req,
    input wire [READERS-1:0] rd_grant,
    input wire orderq_empty,
    input wire [CTX_W-1:0] order_head,
    input wire m_rpt_tvalid,
    input wire rpt_req_q,
    input wire rpt_wait_q,
    input wire [2:0] rpt_flight
);

  localparam [3:0] CaptureGap = 4'd7;
  localparam [3:0] DecisionGap = 4'd8;
  localparam [3:0] GrantWait = 4'd9;
  localparam [3:0] ReportWait = 4'd14;

  reg init_q = 1'b1;
  integer i;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ghost: cycles since the last capture, and a decision since it
  reg captured_q;
  reg [3:0] since_cap_q;
  reg dec_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_q  <= 1'b0;
      since_cap_q <= 4'd0;
      dec_seen_q  <= 1'b0;
    end else if (capture) begin
      captured_q  <= 1'b1;
      since_cap_q <= 4'd1;
      dec_seen_q  <= 1'b0;
    end else begin
      if (captured_q && since_cap_q != 4'd15) begin
        since_cap_q <= since_cap_q + 4'd1;
      end
      if (ctrl_dec_valid) begin
        dec_seen_q <= 1'b1;
      end
    end
  end

  // ghost: requests waiting, and the report reader's wait
  reg [READERS-1:0] held_q;
  reg [3:0] grant_wait_q;
  reg [3:0] report_wait_q;
  wire head_waits = !orderq_empty && slot_done[order_head] && !m_rpt_tvalid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {READERS{1'b0}};
      grant_wait_q <= 4'd0;
      report_wait_q <= 4'd0;
    end else begin
      held_q <= rd_req & ~rd_grant;
      if (rd_req[RECP_REPORT] && !rd_grant[RECP_REPORT]) begin
        grant_wait_q <= (grant_wait_q == 4'd15) ? 4'd15 : grant_wait_q + 4'd1;
      end else begin
        grant_wait_q <= 4'd0;
      end
      if (head_waits) begin
        report_wait_q <= (report_wait_q == 4'd15) ? 4'd15 : report_wait_q + 4'd1;
      end else begin
        report_wait_q <= 4'd0;
      end
    end
  end

  // The rules that the arbiter proof assumes and the controller must meet. The grant bound is
  // assumed only while they have held, so that it cannot hide a cycle that breaks one.
  reg rules_now;
  reg rules_held_q;

  always @(*) begin
    rules_now = !(capture && ctrl_dec_valid) &&
        (!capture || !captured_q || since_cap_q >= CaptureGap);
    for (i = UNIT_READERS; i < READERS; i = i + 1) begin
      rules_now = rules_now && (!held_q[i] || rd_req[i]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rules_held_q <= 1'b1;
    end else if (!rules_now) begin
      rules_held_q <= 1'b0;
    end
  end

  always @(*) begin
    if (rst_n && !init_q) begin
      // The unit readers hold their requests until the grant, and a decision comes only for an
      // armed window or inside the abort guard, once per window and never in the 7 cycles after
      // the capture.
      for (i = 0; i < UNIT_READERS; i = i + 1) begin
        if (held_q[i]) begin
          assume (rd_req[i]);
        end
      end
      if (ctrl_dec_valid) begin
        assume ((slot_armed != {CTX_NUM{1'b0}}) || !guard_idle);
        assume (captured_q && since_cap_q >= DecisionGap && !dec_seen_q);
      end

      // the record store's grant bound (ctx_arb.sby), proved under the rules asserted below
      if (rules_held_q && rules_now && rd_req[RECP_REPORT] && grant_wait_q == GrantWait) begin
        assume (rd_grant[RECP_REPORT]);
      end

      // the record store's other rules, met by the controller
      for (i = UNIT_READERS; i < READERS; i = i + 1) begin
        if (held_q[i]) begin
          assert (rd_req[i]);
        end
      end
      if (capture) begin
        assert (!captured_q || since_cap_q >= CaptureGap);
        assert (!ctrl_dec_valid);
      end

      // a DONE head's report shows by the 14th cycle with an empty report register
      if (head_waits) begin
        assert (report_wait_q < ReportWait);
      end

`ifdef MCH_FORMAL_TAIL_INVARIANTS
      // strengthening invariants
      assert (rules_held_q);
      assert (grant_wait_q <= GrantWait);
      assert (held_q[RECP_REPORT] || grant_wait_q == 4'd0);
      assert (!head_waits || rpt_req_q || rpt_wait_q || report_wait_q == 4'd0);
      if (rpt_req_q) begin
        assert (report_wait_q == grant_wait_q + 4'd1);
      end
      if (rpt_flight[0]) begin
        assert (report_wait_q <= GrantWait + 4'd2);
      end
      if (rpt_flight[1]) begin
        assert (report_wait_q <= GrantWait + 4'd3);
      end
      if (rpt_flight[2]) begin
        assert (report_wait_q <= GrantWait + 4'd4);
      end
      assert (report_wait_q <= ReportWait);
`endif
    end
  end

endmodule
