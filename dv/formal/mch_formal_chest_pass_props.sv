// Channel pass of the channel estimator, for the prover, bound into mch_chest: once the FULL
// window is stored and g is held, the go, result and fine pulses leave exactly N + 136 cycles
// later, and the pass's snapshots-done notice leaves before them
module mch_formal_chest_pass_props #(
    parameter integer CTRL_D = 17,
    parameter integer DRAIN = 23
) (
    input wire clk,
    input wire rst_n,
    input wire full_first,
    input wire full_last,
    input wire [3:0] rec_nlog2,
    input wire y_busy,
    input wire stored,
    input wire have_g,
    input wire [2:0] bstate,
    input wire [3:0] act_nlog2,
    input wire setup_start,
    input wire [2:0] setup_state,
    input wire [4:0] setup_step,
    input wire [1:0] setup_job,
    input wire [4:0] setup_pat,
    input wire setup_done,
    input wire g_start,
    input wire [2:0] k_shift,
    input wire k_done,
    input wire taps_start,
    input wire t_run,
    input wire [1:0] t_step,
    input wire [2:0] tap_sel0,
    input wire [2:0] tap_sel1,
    input wire [2:0] tap_sel2,
    input wire t_done,
    input wire pass_start,
    input wire [1:0] pass_phase,
    input wire pass_sweep,
    input wire [11:0] pass_slot,
    input wire [5:0] pass_drain,
    input wire pass_done,
    input wire [2*CTRL_D-1:0] ctrl_snap0,
    input wire [2*CTRL_D-1:0] ctrl_snap1,
    input wire [2*CTRL_D-1:0] ctrl_last,
    input wire [1:0] write_pend,
    input wire pass_write,
    input wire cordic_start,
    input wire [3:0] cordic_state,
    input wire [3:0] cordic_step,
    input wire cordic_done,
    input wire noise_start,
    input wire [2:0] noise_state,
    input wire [4:0] noise_step,
    input wire noise_done,
    input wire go,
    input wire res,
    input wire fine,
    input wire grid_release,
    input wire [3:0] snap_queue,
    input wire snap_block,
    input wire outp_sdone,
    input wire sdone_pend,
    input wire sdone_go
);

  // unit states
  localparam [2:0] BsIdle = 3'd0;
  localparam [2:0] BsKick = 3'd1;
  localparam [2:0] BsSlope = 3'd2;
  localparam [2:0] BsAngle = 3'd3;
  localparam [2:0] BsTaps = 3'd4;
  localparam [2:0] BsSmooth = 3'd5;
  localparam [2:0] BsNoise = 3'd6;
  localparam [2:0] StIdle = 3'd0;
  localparam [2:0] StTaps = 3'd1;
  localparam [2:0] StDiv = 3'd2;
  localparam [2:0] StPat = 3'd3;
  localparam [2:0] StDone = 3'd4;
  localparam [1:0] PhIdle = 2'd0;
  localparam [1:0] PhPro = 2'd1;
  localparam [1:0] PhSweep = 2'd2;
  localparam [1:0] PhDrain = 2'd3;

  // offsets from the start cycle, with H = N/2
  localparam integer SlopeAt = 6;
  localparam integer PassLen = 2 * 4 + 4 + DRAIN + 2;
  localparam integer AngleAfter = 1;
  localparam integer AngleLen = 22;
  localparam integer TapsLen = 7;
  localparam integer NoiseLen = 22;
  localparam integer WriteLast = 15;
  localparam integer PendMost = 20;
  localparam integer SetupDoneAt = 92;
  // The age is 0 in the cycle after the first beat, so 256 beats end at age 254.
  localparam integer WindowMin = 254;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ghost: cycles since the FULL window's first beat (saturating), the run of the burst's
  // sequence from its start cycle, the wait of the pass's notice, and the output pass's busy run
  wire start_now = (bstate == BsIdle) & y_busy & stored & have_g & setup_done;
  wire out_busy = snap_block | outp_sdone;
  reg [8:0] full_age_q;
  reg full_seen_q;
  reg running_q;
  reg [12:0] run_q;
  reg [4:0] pend_age_q;
  reg [2:0] busy_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_age_q <= 9'd0;
      full_seen_q <= 1'b0;
      running_q <= 1'b0;
      run_q <= 13'd0;
      pend_age_q <= 5'd0;
      busy_run_q <= 3'd0;
    end else begin
      if (full_first) begin
        full_age_q  <= 9'd0;
        full_seen_q <= 1'b1;
      end else if (full_age_q != 9'd511) begin
        full_age_q <= full_age_q + 9'd1;
      end

      if (start_now) begin
        running_q <= 1'b1;
        run_q <= 13'd1;
      end else if (go) begin
        running_q <= 1'b0;
        run_q <= 13'd0;
      end else if (running_q) begin
        run_q <= run_q + 13'd1;
      end

      pend_age_q <= sdone_pend ? pend_age_q + 5'd1 : 5'd0;
      busy_run_q <= out_busy ? busy_run_q + 3'd1 : 3'd0;
    end
  end

  // burst geometry
  wire [12:0] size = 13'd1 << act_nlog2;
  wire [12:0] quarter = size >> 2;
  wire [12:0] half = size >> 1;
  wire [12:0] smooth_at = half + SlopeAt + PassLen + AngleAfter + AngleLen + 1 + TapsLen + 1;
  wire [12:0] angle_at = half + SlopeAt + PassLen + 1;
  wire [12:0] taps_at = angle_at + AngleLen + 1;
  wire [12:0] noise_at = smooth_at + half + PassLen + 1;
  wire [12:0] go_at = noise_at + NoiseLen + 1;
  wire [2:0] queue_count = {2'b00, snap_queue[0]} + {2'b00, snap_queue[1]} +
      {2'b00, snap_queue[2]} + {2'b00, snap_queue[3]};

  // pass position at a run offset from its own start
  function pass_ok;
    input [12:0] offset;
    input [12:0] quarter_bins;
    input [1:0] phase;
    input sweep;
    input [11:0] slot;
    input [5:0] drain;
    input start;
    input done;
    reg [12:0] sweep_len;
    reg [12:0] into;
    begin
      sweep_len = quarter_bins + 13'd4;
      pass_ok = 1'b0;
      if (offset == 13'd0) begin
        pass_ok = (phase == PhIdle) && start && !done;
      end else if (offset <= 13'd4) begin
        pass_ok = (phase == PhPro) && ({1'b0, slot} == offset - 13'd1) && !sweep && !start && !done;
      end else if (offset < 13'd5 + 2 * sweep_len) begin
        into = offset - 13'd5;
        pass_ok = (phase == PhSweep) && !start && !done &&
            (sweep == (into >= sweep_len)) &&
            ({1'b0, slot} == (into >= sweep_len ? into - sweep_len : into));
      end else if (offset < 13'd5 + 2 * sweep_len + DRAIN + 1) begin
        pass_ok = (phase == PhDrain) && !start && !done &&
            ({7'd0, drain} == offset - 13'd5 - 2 * sweep_len);
      end else if (offset == 13'd5 + 2 * sweep_len + DRAIN + 1) begin
        pass_ok = (phase == PhIdle) && done && !start;
      end
    end
  endfunction

  integer i;

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end

    // legal sizes in the record copy, and a FULL window of at least 256 beats (a reset may cut
    // one, and its rest then comes without a first beat)
    if (full_first) begin
      assume (rec_nlog2 >= 4'd8 && rec_nlog2 <= 4'd12);
    end
    if (full_last) begin
      assume (!full_first && (!full_seen_q || full_age_q >= WindowMin));
    end

    // the output pass never sends a snapshot or a notice in four cycles running
    if (busy_run_q == 3'd3) begin
      assume (!out_busy);
    end

    if (rst_n && !init_q) begin
      // the sequence starts in the first cycle with the window stored and g held
      if ((bstate == BsIdle) && y_busy && stored && have_g) begin
        assert (setup_done);
      end

      // results exactly N + 136 cycles after the start, the grid released at N + 113
      assert (go == (running_q && run_q == go_at));
      assert (res == go);
      assert (fine == go);
      assert (grid_release == (running_q && run_q == noise_at));

      // the pass's notice leaves within 20 cycles and before the results
      if (sdone_pend) begin
        assert (pend_age_q <= PendMost);
        assert (running_q && run_q >= noise_at && run_q < go_at);
      end

      // the notice leaves only once every snapshot of the pass is written
      if (sdone_go) begin
        assert (queue_count == 3'd0 && pass_phase == PhIdle);
      end

      // the pass's last channel-store write is decided 33 cycles before the results
      if (pass_write) begin
        assert (running_q && run_q + 13'd33 <= go_at);
      end

`ifndef MCH_FORMAL_NO_LEMMAS
      // strengthening invariants: the setup unit against the FULL window's age
      if (!y_busy) begin
        assert ((setup_state == StIdle) || (setup_state == StDone && setup_step == 5'd3));
        assert (!setup_start);
        assert (!running_q || go);
      end
      if (y_busy) begin
        assert (full_seen_q);
      end
      if (y_busy || running_q) begin
        assert (act_nlog2 >= 4'd8 && act_nlog2 <= 4'd12);
      end
      if (stored && y_busy) begin
        assert (full_age_q >= WindowMin + 1);
      end
      if (y_busy && !running_q) begin
        assert (bstate == BsIdle);
        assert (setup_start == (full_age_q == 9'd0));
        if (full_age_q == 9'd0) begin
          assert (setup_state == StIdle || (setup_state == StDone && setup_step == 5'd3));
        end else if (full_age_q <= 9'd8) begin
          assert (setup_state == StTaps && {4'd0, setup_step} == full_age_q - 9'd1);
        end else if (full_age_q <= 9'd72) begin
          assert (setup_state == StDiv);
          assert ({2'b00, setup_job, setup_step[3:0]} == full_age_q - 9'd9 && !setup_step[4]);
        end else if (full_age_q <= 9'd88) begin
          assert (setup_state == StPat && {4'd0, setup_pat} == full_age_q - 9'd73);
        end else if (full_age_q < SetupDoneAt) begin
          assert (setup_state == StDone && {4'd0, setup_step} == full_age_q - 9'd89);
        end else begin
          assert (setup_state == StDone && setup_step == 5'd3);
        end
      end

      // strengthening invariants: the sequence by its run count
      if (running_q) begin
        assert (stored && have_g);
        assert (run_q >= 13'd1 && run_q <= go_at);
        assert (setup_state == StDone && setup_step == 5'd3 && !setup_start);
        assert (y_busy == (run_q != go_at));
        if (run_q <= 13'd5) begin
          assert (bstate == BsKick);
        end else if (run_q < angle_at) begin
          assert (bstate == BsSlope);
        end else if (run_q < taps_at) begin
          assert (bstate == BsAngle);
        end else if (run_q < smooth_at) begin
          assert (bstate == BsTaps);
        end else if (run_q < noise_at) begin
          assert (bstate == BsSmooth);
        end else if (run_q < go_at) begin
          assert (bstate == BsNoise);
        end else begin
          assert (bstate == BsIdle);
        end

        assert (g_start == (run_q == 13'd1));
        assert (k_shift == ((run_q == 13'd2) ? 3'b001 : (run_q == 13'd3) ? 3'b010 :
                            (run_q == 13'd4) ? 3'b100 : 3'b000));
        if (run_q >= 13'd2 && run_q <= 13'd4) begin
          assert (!k_done);
        end
        if (run_q >= 13'd5) begin
          assert (k_done);
        end

        if (run_q >= SlopeAt && run_q < angle_at) begin
          assert (pass_ok(run_q - SlopeAt, quarter, pass_phase, pass_sweep, pass_slot, pass_drain,
                          pass_start, pass_done));
        end else if (run_q >= smooth_at && run_q < noise_at) begin
          assert (pass_ok(run_q - smooth_at, quarter, pass_phase, pass_sweep, pass_slot,
                          pass_drain, pass_start, pass_done));
        end else begin
          assert (pass_phase == PhIdle && !pass_start && !pass_done);
        end

        if (run_q == angle_at) begin
          assert (cordic_start && cordic_state == 4'd0 && !cordic_done);
        end else if (run_q > angle_at && run_q < angle_at + 13'd5) begin
          assert ({9'd0, cordic_state} == run_q - angle_at && !cordic_start && !cordic_done);
        end else if (run_q >= angle_at + 13'd5 && run_q < angle_at + 13'd19) begin
          assert (cordic_state == 4'd5 && !cordic_start && !cordic_done);
          assert ({9'd0, cordic_step} == run_q - angle_at - 13'd5);
        end else if (run_q >= angle_at + 13'd19 && run_q < angle_at + AngleLen) begin
          assert ({9'd0, cordic_state} == run_q - angle_at - 13'd13 && !cordic_start && !cordic_done);
        end else if (run_q == angle_at + AngleLen) begin
          assert (cordic_state == 4'd0 && cordic_done && !cordic_start);
        end else begin
          assert (cordic_state == 4'd0 && !cordic_done && !cordic_start);
        end

        assert (taps_start == (run_q == taps_at));
        assert (t_run == (run_q > taps_at && run_q <= taps_at + 13'd3));
        if (t_run) begin
          assert ({11'd0, t_step} == run_q - taps_at - 13'd1);
        end
        assert (tap_sel0 == ((run_q == taps_at + 13'd2) ? 3'b001 : (run_q == taps_at + 13'd3) ? 3'b010 :
                             (run_q == taps_at + 13'd4) ? 3'b100 : 3'b000));
        assert (tap_sel1 == ((run_q == taps_at + 13'd3) ? 3'b001 : (run_q == taps_at + 13'd4) ? 3'b010 :
                             (run_q == taps_at + 13'd5) ? 3'b100 : 3'b000));
        assert (tap_sel2 == ((run_q == taps_at + 13'd4) ? 3'b001 : (run_q == taps_at + 13'd5) ? 3'b010 :
                             (run_q == taps_at + 13'd6) ? 3'b100 : 3'b000));
        assert (t_done == (run_q == taps_at + TapsLen));

        if (run_q == noise_at) begin
          assert (noise_start && noise_state == 3'd0 && !noise_done);
        end else if (run_q > noise_at && run_q < noise_at + 13'd4) begin
          assert ({10'd0, noise_state} == run_q - noise_at && !noise_start && !noise_done);
        end else if (run_q >= noise_at + 13'd4 && run_q < noise_at + 13'd21) begin
          assert (noise_state == 3'd4 && !noise_start && !noise_done);
          assert ({8'd0, noise_step} == run_q - noise_at - 13'd4);
        end else if (run_q == noise_at + 13'd21) begin
          assert (noise_state == 3'd5 && !noise_start && !noise_done);
        end else if (run_q == go_at - 13'd1) begin
          assert (noise_state == 3'd0 && noise_done && !noise_start);
        end else begin
          assert (noise_state == 3'd0 && !noise_done && !noise_start);
        end
      end else begin
        assert (bstate == BsIdle);
        assert (!g_start && k_shift == 3'b000);
        assert (pass_phase == PhIdle && !pass_start && !pass_done);
        assert (cordic_state == 4'd0 && !cordic_start && !cordic_done);
        assert (!taps_start && !t_run && tap_sel0 == 3'b000 && tap_sel1 == 3'b000);
        assert (tap_sel2 == 3'b000 && !t_done);
        assert (noise_state == 3'd0 && !noise_start && !noise_done);
        assert (run_q == 13'd0);
      end

      // strengthening invariants: the pass's control pipeline carries no snapshot or word end
      // from a cycle outside the real slots of a sweep
      for (i = 0; i < 2 * CTRL_D; i = i + 1) begin
        if (pass_phase == PhIdle || pass_phase == PhPro ||
            (pass_phase == PhDrain && (i % CTRL_D) <= pass_drain + 3) ||
            (pass_phase == PhSweep && pass_sweep && {1'b0, pass_slot} > quarter &&
             (i % CTRL_D) < pass_slot - quarter[11:0])) begin
          assert (!ctrl_snap0[i] && !ctrl_snap1[i] && !ctrl_last[i]);
        end
      end
      if (write_pend[0]) begin
        assert (pass_phase == PhSweep || (pass_phase == PhDrain && pass_drain <= WriteLast - 2));
      end
      if (write_pend[1]) begin
        assert (pass_phase == PhSweep || (pass_phase == PhDrain && pass_drain <= WriteLast - 1));
      end
      if (pass_write) begin
        assert (pass_phase == PhSweep || (pass_phase == PhDrain && pass_drain <= WriteLast));
      end

      // strengthening invariants: the notice's wait, ranked by the snapshots still queued
      assert (busy_run_q <= 3'd3);
      if (running_q && run_q == noise_at) begin
        assert (sdone_pend);
      end
      if (sdone_pend) begin
        assert (running_q && run_q == noise_at + {8'd0, pend_age_q});
        assert ({2'b00, pend_age_q} + 7'd4 * {4'd0, queue_count} <= 7'd16 + {4'd0, busy_run_q});
      end
`endif
    end
  end

endmodule
