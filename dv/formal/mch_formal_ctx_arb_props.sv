// Record store arbiter wait bounds for the prover, bound into mch_ctrl_ctx
module mch_formal_ctx_arb_props #(
    parameter integer READERS = 7,
    parameter integer POINTER_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire cap_valid,
    input wire dec_valid,
    input wire [READERS-1:0] rd_req,
    input wire [READERS-1:0] rd_grant,
    input wire [POINTER_W-1:0] pointer_q
);

  localparam integer WAIT_W = 4;
  localparam [WAIT_W-1:0] NonWriteMax = READERS - 1;
  localparam [WAIT_W-1:0] WaitMax = 4'd9;
  localparam [3:0] CaptureGap = 4'd7;
  localparam [3:0] DecisionGap = 4'd8;

  reg init_q = 1'b1;
  integer i;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire write_now = cap_valid | dec_valid;

  // ghost: cycles and write-free cycles of each reader's current wait
  reg [WAIT_W-1:0] wait_q[0:READERS-1];
  reg [WAIT_W-1:0] free_q[0:READERS-1];
  reg [READERS-1:0] held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < READERS; i = i + 1) begin
        wait_q[i] <= {WAIT_W{1'b0}};
        free_q[i] <= {WAIT_W{1'b0}};
      end
      held_q <= {READERS{1'b0}};
    end else begin
      for (i = 0; i < READERS; i = i + 1) begin
        if (rd_req[i] && !rd_grant[i]) begin
          if (wait_q[i] != 4'd15) begin
            wait_q[i] <= wait_q[i] + 4'd1;
          end
          if (!write_now && free_q[i] != 4'd15) begin
            free_q[i] <= free_q[i] + 4'd1;
          end
        end else begin
          wait_q[i] <= {WAIT_W{1'b0}};
          free_q[i] <= {WAIT_W{1'b0}};
        end
      end
      held_q <= rd_req & ~rd_grant;
    end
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
    end else if (cap_valid) begin
      captured_q  <= 1'b1;
      since_cap_q <= 4'd1;
      dec_seen_q  <= 1'b0;
    end else begin
      if (captured_q && since_cap_q != 4'd15) begin
        since_cap_q <= since_cap_q + 4'd1;
      end
      if (dec_valid) begin
        dec_seen_q <= 1'b1;
      end
    end
  end

  // cyclic distance from the round-robin pointer to a reader
  function automatic [WAIT_W-1:0] distance;
    input integer reader;
    input [POINTER_W-1:0] pointer;
    integer difference;
    begin
      difference = reader - pointer;
      if (difference < 0) begin
        difference = difference + READERS;
      end
      distance = difference[WAIT_W-1:0];
    end
  endfunction

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (rst_n && !init_q) begin
      // a request is held until its grant
      for (i = 0; i < READERS; i = i + 1) begin
        if (held_q[i]) begin
          assume (rd_req[i]);
        end
      end

`ifdef MCH_FORMAL_WRITE_SPACING
      // captures at least 7 cycles apart, one decision per window, not before the window is armed
      if (cap_valid) begin
        assume (!captured_q || since_cap_q >= CaptureGap);
        assume (!dec_valid);
      end
      if (dec_valid) begin
        assume (captured_q && since_cap_q >= DecisionGap && !dec_seen_q);
      end
`endif

      // one grant at a time, only to a request, never in a write cycle
      assert ((rd_grant & (rd_grant - 1'b1)) == {READERS{1'b0}});
      assert ((rd_grant & ~rd_req) == {READERS{1'b0}});
      assert (!write_now || rd_grant == {READERS{1'b0}});

      // a request is granted in its seventh cycle without a write at the latest
      for (i = 0; i < READERS; i = i + 1) begin
        assert (free_q[i] <= NonWriteMax);
        if (rd_req[i] && !write_now && free_q[i] == NonWriteMax) begin
          assert (rd_grant[i]);
        end
      end

`ifdef MCH_FORMAL_WRITE_SPACING
      // and by the ninth cycle after it was raised
      for (i = 0; i < READERS; i = i + 1) begin
        assert (wait_q[i] <= WaitMax);
        if (rd_req[i] && wait_q[i] == WaitMax) begin
          assert (rd_grant[i]);
        end
      end
`endif

`ifdef MCH_FORMAL_ARB_INVARIANTS
      // strengthening invariants
      assert (pointer_q < READERS);
      for (i = 0; i < READERS; i = i + 1) begin
        assert (free_q[i] + distance(i, pointer_q) <= NonWriteMax);
        assert (free_q[i] <= wait_q[i]);
        assert (held_q[i] || wait_q[i] == {WAIT_W{1'b0}});
      end
`endif
    end
  end

endmodule
