// Double correlator from arming to its pass, for the prover, bound into mch_dcor: under the
// arming contract and the record store's grant bound the unit waits for the window's first
// beat 22 cycles after the arming at the latest, and from then on it drops no beat of the window
module mch_formal_dcor_arm_props (
    input wire clk,
    input wire rst_n,
    input wire arm,
    input wire abort_hit,
    input wire [3:0] state,
    input wire [2:0] setup_count,
    input wire rec_req,
    input wire rec_grant,
    input wire rec_valid,
    input wire rec_asks,
    input wire rec_flight,
    input wire rec_filled,
    input wire beat_valid,
    input wire beat_first,
    input wire beat_take,
    input wire pass_done,
    input wire dec_valid
);

  localparam [3:0] StIdle = 4'd0;
  localparam [3:0] StArm = 4'd1;
  localparam [3:0] StSetup = 4'd2;
  localparam [3:0] StWait = 4'd3;
  localparam [3:0] StStream = 4'd4;
  localparam [3:0] StFinish = 4'd9;
  localparam [5:0] AbortGap = 6'd35;
  localparam [3:0] GrantMost = 4'd9;
  localparam [5:0] WaitBy = 6'd22;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ghost: cycles since the last arming and since the last abort of an open window, whether the
  // window armed last is still open, the request's wait and the grants of the last 3 cycles
  reg [5:0] arm_age_q;
  reg [5:0] abort_age_q;
  reg live_q;
  reg [3:0] req_age_q;
  reg [2:0] grant_pipe_q;
  reg [3:0] prev_state_q;
  reg prev_first_q;
  reg prev_valid_q;
  reg prev_pass_done_q;
  reg prev_quiet_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_age_q <= 6'd63;
      abort_age_q <= AbortGap;
      live_q <= 1'b0;
      req_age_q <= 4'd0;
      grant_pipe_q <= 3'd0;
      prev_state_q <= StIdle;
      prev_first_q <= 1'b0;
      prev_valid_q <= 1'b0;
      prev_pass_done_q <= 1'b0;
      prev_quiet_q <= 1'b0;
    end else begin
      if (arm) begin
        arm_age_q <= 6'd1;
        live_q <= 1'b1;
      end else begin
        if (arm_age_q != 6'd63) begin
          arm_age_q <= arm_age_q + 6'd1;
        end
        if (abort_hit || dec_valid) begin
          live_q <= 1'b0;
        end
      end
      if (abort_hit) begin
        abort_age_q <= 6'd1;
      end else if (abort_age_q != 6'd63) begin
        abort_age_q <= abort_age_q + 6'd1;
      end
      req_age_q <= (rec_req && !rec_grant) ? req_age_q + 4'd1 : 4'd0;
      grant_pipe_q <= {grant_pipe_q[1:0], rec_grant};
      prev_state_q <= state;
      prev_first_q <= beat_valid && beat_first;
      prev_valid_q <= beat_valid;
      prev_pass_done_q <= pass_done;
      prev_quiet_q <= !arm && !abort_hit;
    end
  end

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end

    // the arming contract of the unit, and the record store's grant and read latency
    if (arm) begin
      assume (state == StIdle && abort_age_q >= AbortGap);
    end
    if (rec_grant) begin
      assume (rec_req);
    end
    if (rec_req && req_age_q == GrantMost) begin
      assume (rec_grant);
    end
    assume (rec_valid == grant_pipe_q[2]);

    if (rst_n && !init_q) begin
      // waiting for the first beat by the 22nd cycle after the arming
      if (state == StArm || state == StSetup) begin
        assert (live_q && arm_age_q < WaitBy);
      end

      // the first beat starts the pass and is taken
      if (state == StWait && beat_valid && beat_first) begin
        assert (beat_take);
      end
      if (prev_state_q == StWait && prev_quiet_q) begin
        assert (state == (prev_first_q ? StStream : StWait));
      end

      // while the pass runs every beat is taken, until its end
      if (state == StStream && beat_valid) begin
        assert (beat_take);
      end
      if (prev_state_q == StStream && prev_quiet_q) begin
        assert (state == (prev_pass_done_q ? 4'd5 : StStream));
      end

`ifndef MCH_FORMAL_NO_LEMMAS
      // strengthening invariants: the record read of the arming in flight
      assert (req_age_q <= GrantMost);
      assert (!(rec_asks && rec_flight) && !(rec_asks && rec_filled) && !(rec_flight && rec_filled));
      assert (rec_flight == (grant_pipe_q != 3'd0));
      assert (grant_pipe_q == 3'd0 || grant_pipe_q == 3'd1 || grant_pipe_q == 3'd2 ||
              grant_pipe_q == 3'd4);
      assert (!rec_filled || state == StArm || (state == StIdle && abort_age_q < arm_age_q));
      if (rec_asks) begin
        assert (req_age_q == arm_age_q - 6'd1);
      end
      if (grant_pipe_q[0]) begin
        assert (arm_age_q >= 6'd2 && arm_age_q <= {2'b00, GrantMost} + 6'd2);
      end
      if (grant_pipe_q[1]) begin
        assert (arm_age_q >= 6'd3 && arm_age_q <= {2'b00, GrantMost} + 6'd3);
      end
      if (grant_pipe_q[2]) begin
        assert (arm_age_q >= 6'd4 && arm_age_q <= {2'b00, GrantMost} + 6'd4);
      end
      if (rec_filled) begin
        assert (arm_age_q >= 6'd5 && arm_age_q <= {2'b00, GrantMost} + 6'd5);
      end
      if (state == StArm) begin
        assert (rec_asks || rec_flight || rec_filled);
        assert (arm_age_q >= 6'd1 && setup_count == 3'd0);
      end
      if (rec_asks || rec_flight) begin
        assert (state == StArm || (state == StIdle && abort_age_q < arm_age_q));
        assert (arm_age_q <= {2'b00, GrantMost} + 6'd4);
      end
      if (state == StSetup) begin
        assert (arm_age_q >= 6'd6 + {3'd0, setup_count});
        assert (arm_age_q <= {2'b00, GrantMost} + 6'd6 + {3'd0, setup_count});
        assert (setup_count <= 3'd6);
      end
      if (state != StIdle) begin
        assert (live_q);
      end
`endif
    end
  end

endmodule
