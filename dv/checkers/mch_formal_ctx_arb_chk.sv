// Record store arbiter: wait bounds of every reader, and the spacing of the writes they rest on
module mch_formal_ctx_arb_chk #(
    parameter int READERS = 7
) (
    input logic clk,
    input logic rst_n,
    input logic cap_valid,
    input logic dec_valid,
    input logic [READERS-1:0] rd_req,
    input logic [READERS-1:0] rd_grant
);

  localparam int NonWriteMax = READERS - 1;
  localparam int WaitMax = 9;
  localparam int CaptureGap = 7;
  localparam int DecisionGap = 8;

  logic write_now;
  assign write_now = cap_valid | dec_valid;

  // waits: all cycles, and cycles without a write
  int wait_cycles[READERS];
  int free_cycles[READERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (wait_cycles[i]) begin
        wait_cycles[i] <= 0;
        free_cycles[i] <= 0;
      end
    end else begin
      foreach (wait_cycles[i]) begin
        if (rd_req[i] && !rd_grant[i]) begin
          wait_cycles[i] <= wait_cycles[i] + 1;
          free_cycles[i] <= free_cycles[i] + (write_now ? 0 : 1);
        end else begin
          wait_cycles[i] <= 0;
          free_cycles[i] <= 0;
        end
      end
    end
  end

  // writes since reset
  logic captured_q;
  int since_cap_q;
  logic dec_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_q  <= 1'b0;
      since_cap_q <= 0;
      dec_seen_q  <= 1'b0;
    end else if (cap_valid) begin
      captured_q  <= 1'b1;
      since_cap_q <= 1;
      dec_seen_q  <= 1'b0;
    end else begin
      if (captured_q && since_cap_q < 1000) since_cap_q <= since_cap_q + 1;
      if (dec_valid) dec_seen_q <= 1'b1;
    end
  end

  for (genvar r = 0; r < READERS; r++) begin : g_reader
    a_seventh_free_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req[r] && !write_now && free_cycles[r] == NonWriteMax |-> rd_grant[r])
    else $error("record reader %0d not granted in its seventh cycle without a write", r);

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req[r] && wait_cycles[r] == WaitMax |-> rd_grant[r])
    else $error("record reader %0d waited more than %0d cycles", r, WaitMax);
  end

  a_capture_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid |-> !captured_q || since_cap_q >= CaptureGap)
  else $error("record store: capture %0d cycles after the last one", since_cap_q);

  a_decision_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> captured_q && since_cap_q >= DecisionGap && !dec_seen_q && !cap_valid)
  else $error("record store: decision %0d cycles after the last capture, or a second one", since_cap_q);

endmodule
