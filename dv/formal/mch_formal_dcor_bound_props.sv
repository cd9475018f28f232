// Double correlator decision bound for the prover, bound into mch_dcor
module mch_formal_dcor_bound_props #(
    parameter integer TIME_W = 64,
    parameter integer IDX_W = 14,
    parameter integer REL_W = 25,
    parameter integer DPOS_W = 24,
    parameter integer PASS_W = 3,
    parameter integer CURVE_AW = 12,
    parameter integer SPAN_W = 12,
    parameter integer CP_W = 11,
    parameter integer WIN_W = 12,
    parameter integer PAIRS_W = 3,
    parameter integer NLOG2_W = 4,
    parameter integer SIZE_W = 13,
    parameter integer CTX_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire [3:0] state,
    input wire [2:0] setup_count,
    input wire arm_hit,
    input wire [CTX_W-1:0] arm_ctx,
    input wire abort_valid,
    input wire [CTX_W-1:0] abort_ctx,
    input wire [CTX_W-1:0] ctx,
    input wire abort_hit,
    input wire dec_valid,
    input wire met_valid,
    input wire [TIME_W-1:0] met_time,
    input wire [TIME_W-1:0] arm_open,
    input wire beat_valid,
    input wire beat_take,
    input wire [TIME_W-1:0] beat_time,

    // window configuration and geometry
    input wire [NLOG2_W-1:0] nlog2,
    input wire [SIZE_W-1:0] size,
    input wire [CP_W-1:0] cp,
    input wire [WIN_W-1:0] win,
    input wire [PAIRS_W-1:0] pairs,
    input wire [SPAN_W-1:0] span_reg,
    input wire [SPAN_W-1:0] span,
    input wire [SIZE_W-1:0] symbol_len,
    input wire [IDX_W-1:0] range,
    input wire [IDX_W-1:0] win_end,
    input wire [SPAN_W-1:0] peak_margin,
    input wire [IDX_W-1:0] region_low,
    input wire [IDX_W-1:0] region_high,
    input wire [DPOS_W-1:0] delta,
    input wire [5*DPOS_W-1:0] pass_base,
    input wire [REL_W-1:0] end_rel,
    input wire [TIME_W-1:0] open,
    input wire [TIME_W-1:0] base,

    // position pipeline
    input wire [6:0] pos_valid,
    input wire [32:0] pos_low_s1,
    input wire [TIME_W-33:0] pos_high_s1,
    input wire pos_neg_s2,
    input wire pos_far_s2,
    input wire [REL_W-1:0] pos_rel_s2,
    input wire pos_past_s3,
    input wire pos_outside_s3,
    input wire [4:0] pos_hit_s3,
    input wire [PASS_W-1:0] pos_first_hit_s3,
    input wire [IDX_W-1:0] pos_hit_offset,
    input wire pos_past_s4,
    input wire pos_inrange_s4,
    input wire [PASS_W-1:0] pos_pass_s4,
    input wire [IDX_W-1:0] pos_index_s4,
    input wire [2:0] pos_past_late,
    input wire [2:0] pos_inrange_late,
    input wire [2:0] pos_record_late,
    input wire [2:0] pos_last_late,
    input wire [2:0] pos_end_late,
    input wire [3*IDX_W-1:0] pos_index_late,
    input wire [6:0] sc_valid,

    // curve stage
    input wire [2:0] cv_valid,
    input wire [2:0] cv_past,
    input wire [2:0] cv_last,
    input wire [2:0] cv_end,
    input wire [3*IDX_W-1:0] cv_index,
    input wire curve_valid_s1,
    input wire curve_valid_s2,
    input wire curve_out_valid,
    input wire curve_wpend,

    // edge stream
    input wire [2:0] ed_valid,
    input wire [2:0] ed_past,
    input wire [1:0] ed_region,
    input wire [2:0] ed_last,
    input wire [2:0] ed_end,
    input wire [3*IDX_W-1:0] ed_index,
    input wire pass_done,
    input wire have_peak,
    input wire [IDX_W-1:0] peak_idx,

    // left scan
    input wire [2:0] prep_count,
    input wire scan_issue,
    input wire [CURVE_AW-1:0] scan_addr,
    input wire [CURVE_AW-1:0] scan_stop,
    input wire [IDX_W-1:0] scan_low,
    input wire scan_valid,
    input wire [CURVE_AW-1:0] scan_req_addr,
    input wire [1:0] sr_valid,
    input wire [1:0] sr_lastword,
    input wire hit_valid,
    input wire hit_lastword,
    input wire left_found,

    // decision steps and divider
    input wire [2:0] mid_step,
    input wire [2:0] lag_wait,
    input wire lag_ok,
    input wire div_start,
    input wire div_busy,
    input wire [5:0] div_count,
    input wire div_done,
    input wire div_ready,
    input wire found
);

  localparam [3:0] StIdle = 4'd0;
  localparam [3:0] StArm = 4'd1;
  localparam [3:0] StSetup = 4'd2;
  localparam [3:0] StWait = 4'd3;
  localparam [3:0] StStream = 4'd4;
  localparam [3:0] StPrep = 4'd5;
  localparam [3:0] StScan = 4'd6;
  localparam [3:0] StMid = 4'd7;
  localparam [3:0] StLag = 4'd8;
  localparam [3:0] StFinish = 4'd9;

  localparam integer CountW = 13;
  localparam [CountW-1:0] CountTop = {CountW{1'b1}};
  localparam [CountW-1:0] StreamLatency = 13'd15;

  reg init_q = 1'b1;
  integer k;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // configuration as the specification derives it
  wire [SIZE_W:0] size_full = {{SIZE_W{1'b0}}, 1'b1} << nlog2;
  wire [SIZE_W:0] span_default = {1'b0, size_full[SIZE_W:1]} + {{(SIZE_W + 1 - CP_W) {1'b0}}, cp};
  wire use_default = (span_reg == {SPAN_W{1'b0}}) ||
      ({{(SIZE_W + 1 - SPAN_W) {1'b0}}, span_reg} > span_default);
  wire [SPAN_W-1:0] span_eff = use_default ? span_default[SPAN_W-1:0] : span_reg;
  wire [23:0] symbol_len_eff = {{(24 - SIZE_W - 1) {1'b0}}, size_full} + {{(24 - CP_W) {1'b0}}, cp};
  wire [IDX_W-1:0] range_eff = {2'b00, win} + {1'b0, span_eff, 1'b0} + {{(IDX_W - 1) {1'b0}}, win[0]};
  wire [IDX_W-1:0] win_end_eff = {2'b00, win} + {2'b00, span_eff};
  // peak region: the window proper widened by g = min(CP, span - 1) on each side
  wire [SPAN_W-1:0] margin_eff = ({1'b0, cp} < span) ? {1'b0, cp} : span - 1'b1;
  wire [2:0] last_pass = pairs - 3'd1;
  reg [DPOS_W-1:0] last_base;

  always @(*) begin
    case (last_pass)
      3'd1: last_base = pass_base[DPOS_W+:DPOS_W];
      3'd2: last_base = pass_base[2*DPOS_W+:DPOS_W];
      3'd3: last_base = pass_base[3*DPOS_W+:DPOS_W];
      3'd4: last_base = pass_base[4*DPOS_W+:DPOS_W];
      default: last_base = pass_base[0+:DPOS_W];
    endcase
  end

  wire geometry_ready = (state == StWait) || (state == StStream) || (state == StPrep) ||
      (state == StScan) || (state == StMid) || (state == StLag) || (state == StFinish);
  wire loaded = geometry_ready || (state == StSetup);

  // lag record: from the peak region's low end to the end of the window proper
  function automatic in_record;
    input [IDX_W-1:0] index;
    begin
      in_record = (index >= region_low) && (index < win_end);
    end
  endfunction

  function automatic in_region;
    input [IDX_W-1:0] index;
    begin
      in_region = (index >= region_low) && (index <= region_high);
    end
  endfunction

  // A beat ends the pass when it lies at index L-1 of the last pass or past it. The offset from
  // the base is a signed 64-bit number, as the time counter wraps only after 2^64 samples.
  function automatic ends_pass;
    input [TIME_W-1:0] rel;
    begin
      ends_pass = !rel[TIME_W-1] &&
          (rel >= {{(TIME_W - REL_W) {1'b0}}, end_rel} - {{(TIME_W - 1) {1'b0}}, 1'b1});
    end
  endfunction

  wire [TIME_W-1:0] take_rel = beat_time - base;
  wire [31:0] s1_rel_high = pos_high_s1 - base[TIME_W-1:32] - {31'd0, pos_low_s1[32]};
  wire [TIME_W-1:0] s1_rel = {s1_rel_high, pos_low_s1[31:0]};
  wire end_take = beat_take && ends_pass(take_rel);

  // ghost: the time of the newest beat
  reg have_last_q;
  reg [TIME_W-1:0] last_time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_last_q <= 1'b0;
      last_time_q <= {TIME_W{1'b0}};
    end else if (met_valid) begin
      have_last_q <= 1'b1;
      last_time_q <= met_time;
    end
  end

  // ghost: the end beat's time and its age from the cycle it reached the unit, and the cycles
  // since the pass end that followed it
  reg [TIME_W-1:0] end_time_q;
  reg waiting_q;
  reg passed_q;
  reg [CountW-1:0] since_q;
  reg [CountW-1:0] after_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      passed_q <= 1'b0;
      since_q <= {CountW{1'b0}};
      after_q <= {CountW{1'b0}};
      end_time_q <= {TIME_W{1'b0}};
    end else if (arm_hit || abort_hit || dec_valid) begin
      waiting_q <= 1'b0;
      passed_q <= 1'b0;
      since_q <= {CountW{1'b0}};
      after_q <= {CountW{1'b0}};
    end else if (waiting_q) begin
      if (since_q != CountTop) begin
        since_q <= since_q + 1'b1;
      end
      if (passed_q && after_q != CountTop) begin
        after_q <= after_q + 1'b1;
      end
      if (!passed_q && pass_done) begin
        passed_q <= 1'b1;
        after_q  <= {{(CountW - 1) {1'b0}}, 1'b1};
      end
    end else if (end_take) begin
      end_time_q <= beat_time;
      waiting_q <= 1'b1;
      since_q <= 13'd2;
      passed_q <= pass_done;
      after_q <= {{(CountW - 1) {1'b0}}, pass_done};
    end
  end

  // ghost: an open window and its context, and the cycles since an abort closed one
  localparam [5:0] AbortGap = 6'd35;
  reg open_q;
  reg [CTX_W-1:0] open_ctx_q;
  reg [5:0] abort_age_q;
  wire dcor_idle = (state == StIdle);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_ctx_q <= {CTX_W{1'b0}};
      abort_age_q <= AbortGap;
    end else if (arm_hit) begin
      open_q <= 1'b1;
      open_ctx_q <= arm_ctx;
    end else if (open_q && abort_valid && abort_ctx == open_ctx_q) begin
      open_q <= 1'b0;
      abort_age_q <= 6'd1;
    end else begin
      if (dec_valid) begin
        open_q <= 1'b0;
      end
      if (abort_age_q < AbortGap) begin
        abort_age_q <= abort_age_q + 6'd1;
      end
    end
  end

  // scan words from the word below the peak down to the word of max(peak - span, 0)
  wire [IDX_W-1:0] peak_below = peak_idx - 1'b1;
  wire [CURVE_AW-1:0] scan_start = peak_below[CURVE_AW:1];
  wire [IDX_W-1:0] peak_low = (peak_idx > {2'b00, span}) ? peak_idx - {2'b00, span} : {IDX_W{1'b0}};
  wire [CountW-1:0] scan_words = {1'b0, scan_start - scan_stop} + 1'b1;
  wire [CountW-1:0] scan_issued = {1'b0, scan_start - scan_addr};
`ifdef MCH_FORMAL_SPEC_FLOOR
  localparam [CountW-1:0] Floor = 13'd50;
`else
  localparam [CountW-1:0] Floor = 13'd51;
`endif
  wire [CountW-1:0] scan_bound = ({1'b0, span} >> 1) + 13'd36;
  wire [CountW-1:0] bound = (scan_bound > Floor) ? scan_bound : Floor;
  wire [CountW-1:0] lag = since_q - after_q;
  wire [TIME_W-1:0] time_top = {2'b11, {(TIME_W - 2) {1'b0}}};

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (rst_n && !init_q) begin
      // The controller arms only legal descriptors: sizes 256 to 4,096, CP a multiple of 8 from
      // 16 to N/4 and windows of 1 to 2,048, of which a late window keeps at least one position.
      // The pass length is free, as every multiplier is cut, but passes do not overlap.
      if (loaded) begin
        assume (nlog2 >= 4'd8 && nlog2 <= 4'd12);
        assume (cp[2:0] == 3'd0 && cp >= 11'd16 && {2'b00, cp} <= size_full[SIZE_W:2]);
        assume (win >= 12'd1 && win <= 12'd2048);
        assume (pairs >= 3'd1 && pairs <= 3'd5);
      end
      if (geometry_ready || (state == StSetup && setup_count >= 3'd2)) begin
        assume (delta < 24'd4194304);
        if (pairs > 3'd1) begin
          assume ({{(DPOS_W - IDX_W) {1'b0}}, range_eff} <= delta);
        end
      end

      // Beat times rise from beat to beat, and times stay below 2^62 samples (three centuries at
      // the top rate), so no offset from a window's base wraps.
      if (met_valid) begin
        assume ((met_time & time_top) == {TIME_W{1'b0}});
        assume (!have_last_q || met_time > last_time_q);
      end
      if (arm_hit) begin
        assume ((arm_open & time_top) == {TIME_W{1'b0}});
      end

      // the decision leaves at most max(span/2 + 36, 51) cycles after the end beat reached the unit
      if (waiting_q) begin
        assert (since_q <= bound);
      end

      // strengthening invariants: state, loaded configuration and derived geometry
      assert (state <= StFinish);
      assert ((open & time_top) == {TIME_W{1'b0}});
      if (state == StArm) begin
        assert (setup_count == 3'd0);
      end
      if (state == StSetup) begin
        assert (setup_count <= 3'd6);
      end
      if (loaded) begin
        assert (size == size_full[SIZE_W-1:0]);
      end
      if (geometry_ready || (state == StSetup && setup_count >= 3'd1)) begin
        assert (span == span_eff);
        assert (span != {SPAN_W{1'b0}});
        assert ({11'd0, symbol_len} == symbol_len_eff);
      end
      if (geometry_ready || (state == StSetup && setup_count >= 3'd2)) begin
        assert (range == range_eff);
        assert (win_end == win_end_eff);
        assert (peak_margin == margin_eff);
        assert (base[31:0] == open[31:0] - {20'd0, span});
      end
      if (geometry_ready || (state == StSetup && setup_count >= 3'd3)) begin
        assert (region_low == {2'b00, span - margin_eff});
        assert (region_high == win_end_eff - 1'b1 + {2'b00, margin_eff});
      end
      if (geometry_ready || (state == StSetup && setup_count >= 3'd3)) begin
        assert (pass_base[0+:DPOS_W] == {DPOS_W{1'b0}});
        assert (pass_base[DPOS_W+:DPOS_W] == delta);
        assert (pass_base[2*DPOS_W+:DPOS_W] == {delta[DPOS_W-2:0], 1'b0});
        assert (pass_base[4*DPOS_W+:DPOS_W] == {delta[DPOS_W-3:0], 2'b00});
        assert (base == open - {{(TIME_W - SPAN_W) {1'b0}}, span});
      end
      if (geometry_ready || (state == StSetup && setup_count >= 3'd4)) begin
        assert (pass_base[3*DPOS_W+:DPOS_W] == {delta[DPOS_W-2:0], 1'b0} + delta);
      end
      if (geometry_ready || (state == StSetup && setup_count >= 3'd5)) begin
        assert (end_rel == {1'b0, last_base} + {{(REL_W - IDX_W) {1'b0}}, range});
      end

      // beat times
      if (have_last_q) begin
        assert ((last_time_q & time_top) == {TIME_W{1'b0}});
      end
      if (beat_valid) begin
        assert (have_last_q && beat_time == last_time_q);
      end

      // pipelines that run in step, and empty ones before the first beat
      assert (sc_valid == pos_valid);
      assert (cv_valid == {curve_out_valid, curve_valid_s2, curve_valid_s1});
      if ((state == StSetup) || (state == StWait)) begin
        assert (!have_peak);
        assert (pos_valid == 7'd0);
        assert (cv_valid == 3'd0 && cv_past == 3'd0);
        assert (ed_valid == 3'd0);
        assert (!pass_done && !curve_wpend);
      end

      // window flags along the stream
      if (geometry_ready) begin
        for (k = 0; k < 3; k = k + 1) begin
          if (pos_valid[4+k] && pos_record_late[k]) begin
            assert (in_record(pos_index_late[k*IDX_W+:IDX_W]));
          end
        end
        for (k = 1; k < 3; k = k + 1) begin
          if (ed_valid[k] && ed_region[k-1]) begin
            assert (in_region(ed_index[k*IDX_W+:IDX_W]));
          end
        end
        if (have_peak) begin
          assert (in_region(peak_idx));
        end
      end

      // the end beat, and the later beats behind it, which all lie past the range
      if (waiting_q) begin
        assert (since_q >= 13'd2);
        assert (have_last_q && last_time_q >= end_time_q);
        assert (ends_pass(end_time_q - base));
        assert (!beat_valid || beat_time > end_time_q);
        assert (!passed_q || (after_q >= 13'd1 && after_q < since_q && lag <= StreamLatency));
        if (pos_valid[0] && since_q >= 13'd3) begin
          assert (!s1_rel[TIME_W-1] && s1_rel >= {{(TIME_W - REL_W) {1'b0}}, end_rel});
        end
        if (pos_valid[1] && since_q >= 13'd4) begin
          assert (!pos_neg_s2 && (pos_far_s2 || pos_rel_s2 >= end_rel));
        end
        if (pos_valid[2] && since_q >= 13'd5) begin
          assert (pos_past_s3 && pos_hit_s3 == 5'd0);
        end
        if (pos_valid[3] && since_q >= 13'd6) begin
          assert (pos_past_s4 && !pos_inrange_s4);
        end
        for (k = 0; k < 3; k = k + 1) begin
          if (pos_valid[4+k] && since_q >= 7 + k) begin
            assert (pos_past_late[k] && !pos_inrange_late[k]);
          end
          if (since_q >= 10 + k) begin
            assert (!cv_valid[k]);
          end
        end
        if (since_q >= 13'd13) begin
          assert (!curve_wpend);
        end
      end
      if (waiting_q && !passed_q) begin
        assert (state == StStream);
        assert (since_q <= StreamLatency);
        case (since_q)
          13'd2: assert (pos_valid[0] && ends_pass(s1_rel));
          13'd3: assert (pos_valid[1] && !pos_neg_s2 && (pos_far_s2 ||
                 {1'b0, pos_rel_s2} >= {1'b0, end_rel} - 1'b1));
          13'd4: assert (pos_valid[2] && (pos_past_s3 ? (pos_hit_s3 == 5'd0) : (pos_hit_s3 != 5'd0 &&
                 pos_first_hit_s3 == last_pass && pos_hit_offset == range - 1'b1)));
          13'd5: assert (pos_valid[3] && (pos_past_s4 ? !pos_inrange_s4 : (pos_inrange_s4 &&
                 pos_pass_s4 == last_pass && pos_index_s4 == range - 1'b1)));
          13'd6: assert (pos_valid[4] && (pos_past_late[0] ? !pos_inrange_late[0] :
                 (pos_inrange_late[0] && pos_last_late[0] && pos_end_late[0])));
          13'd7: assert (pos_valid[5] && (pos_past_late[1] ? !pos_inrange_late[1] :
                 (pos_inrange_late[1] && pos_last_late[1] && pos_end_late[1])));
          13'd8: assert (pos_valid[6] && (pos_past_late[2] ? !pos_inrange_late[2] :
                 (pos_inrange_late[2] && pos_last_late[2] && pos_end_late[2])));
          13'd9: assert (cv_past[0] ? !cv_valid[0] : (cv_valid[0] && cv_last[0] && cv_end[0]));
          13'd10: assert (cv_past[1] ? !cv_valid[1] : (cv_valid[1] && cv_last[1] && cv_end[1]));
          13'd11: assert (cv_past[2] ? !cv_valid[2] : (cv_valid[2] && cv_last[2] && cv_end[2]));
          13'd12: assert (ed_valid[0] && (ed_past[0] || (ed_last[0] && ed_end[0])));
          13'd13: assert (ed_valid[1] && (ed_past[1] || (ed_last[1] && ed_end[1])));
          13'd14: assert (ed_valid[2] && (ed_past[2] || (ed_last[2] && ed_end[2])));
          13'd15: assert (pass_done);
          default: ;
        endcase
      end

      // after the pass end: divider, drain, scan and the decision steps
      if (waiting_q && passed_q) begin
        assert ((state == StPrep) || (state == StScan) || (state == StMid) || (state == StLag) ||
                (state == StFinish) || (state == StIdle && dec_valid));
        assert (!pass_done);
        assert (div_start == (after_q == 13'd1));
        if (after_q >= 13'd2) begin
          assert (div_busy == (after_q <= 13'd33));
          assert (!div_busy || {7'd0, div_count} == after_q - 13'd2);
          assert (div_done == (after_q == 13'd34));
        end
        assert (after_q < 13'd35 || div_ready);
        assert (after_q < 13'd2 || !curve_valid_s1);
        assert (after_q < 13'd3 || !curve_valid_s2);
        assert (after_q < 13'd4 || !curve_out_valid);
        assert (after_q < 13'd5 || !curve_wpend);
        if (state == StPrep) begin
          assert (after_q <= 13'd5 && since_q <= 13'd19);
          assert ({10'd0, prep_count} == ((after_q >= 13'd4) ? 13'd3 : after_q - 13'd1));
        end
        if ((state == StScan) || (state == StMid) || (state == StLag)) begin
          assert (have_peak);
          assert (scan_low == peak_low);
          assert (scan_stop == peak_low[CURVE_AW:1]);
          assert (scan_words <= ({1'b0, span} >> 1) + 13'd1);
        end
        if (state == StScan) begin
          if (scan_issue) begin
            assert (scan_addr >= scan_stop && scan_addr <= scan_start);
            assert (since_q <= 13'd20 + scan_issued);
          end
          if (!left_found && !scan_issue) begin
            assert ((scan_valid && scan_req_addr == scan_stop) || (sr_valid[0] && sr_lastword[0]) ||
                    (sr_valid[1] && sr_lastword[1]) || (hit_valid && hit_lastword));
          end
          if (scan_valid && scan_req_addr == scan_stop) begin
            assert (since_q <= scan_words + 13'd20);
          end
          if (sr_valid[0] && sr_lastword[0]) begin
            assert (since_q <= scan_words + 13'd21);
          end
          if (sr_valid[1] && sr_lastword[1]) begin
            assert (since_q <= scan_words + 13'd22);
          end
          if (hit_valid && hit_lastword) begin
            assert (since_q <= scan_words + 13'd23);
          end
          assert (!scan_valid || scan_req_addr >= scan_stop);
          if (left_found) begin
            assert (since_q <= scan_words + 13'd24);
          end
        end
        if (state == StMid) begin
          assert (since_q <= scan_words + 13'd25 + {10'd0, mid_step});
          assert (mid_step <= 3'd3);
        end
        if (state == StLag) begin
          assert (since_q <= scan_words + 13'd29 + {10'd0, lag_wait});
          assert (lag_wait <= 3'd4);
          assert (lag_ok == (lag_wait == 3'd4));
        end
        if (state == StFinish) begin
          assert ((after_q <= 13'd35 && since_q <= 13'd50) ||
                  (have_peak && since_q <= scan_words + 13'd34));
        end
        if (state == StIdle) begin
          assert (since_q <= 13'd51 || (have_peak && since_q <= scan_words + 13'd35));
        end
      end

`ifdef MCH_FORMAL_LOWER_BOUND
      // the decision leaves no earlier than 51 cycles after the end beat, a window whose peak is
      // below the threshold exactly then
      if (waiting_q && dec_valid) begin
        assert (since_q >= 13'd51);
        if (!found) begin
          assert (since_q == 13'd51);
        end
      end

      // strengthening invariants: no divide of an earlier window once the arming state has
      // flushed it, and no end beat ahead of the ghost's, so the pass ends exactly 15 cycles after it
      if ((state == StSetup) || (state == StWait) || (state == StStream)) begin
        assert (!div_busy && !div_start && !div_done);
      end
      if ((state == StSetup) || (state == StWait) || (state == StStream)) begin
        assert (!div_ready);
      end
      if (state == StPrep || state == StScan || state == StMid || state == StLag ||
          state == StFinish) begin
        assert (div_ready || div_busy || div_done || div_start);
      end
      if (!dcor_idle) begin
        assert (open_q && ctx == open_ctx_q);
      end
      if (dec_valid) begin
        assert (open_q);
      end
      if (open_q) begin
        assert (!dcor_idle || dec_valid);
      end
      if (state == StPrep || state == StScan || state == StMid || state == StLag ||
          state == StFinish) begin
        assert (waiting_q && passed_q);
      end
      if (!open_q) begin
        assert (!pass_done || abort_age_q <= 6'd1);
        assert (!div_start || abort_age_q <= 6'd2);
        assert (!div_busy || {1'b0, abort_age_q} <= {1'b0, div_count} + 7'd3);
        assert (!div_busy || div_count <= 6'd31);
      end
      if (waiting_q && passed_q) begin
        assert (lag == StreamLatency);
        assert (after_q >= 13'd35 || !div_ready);
        if (state == StFinish && !found) begin
          assert (after_q <= 13'd35);
        end
        if (state == StIdle && !found) begin
          assert (after_q == 13'd36);
        end
        if (state == StScan || state == StMid || state == StLag) begin
          assert (found);
        end
      end
      if (state == StStream && !(waiting_q && !passed_q)) begin
        assert (!pass_done);
      end
      if (state == StStream) begin
        if (pos_valid[0] && (!waiting_q || since_q < 13'd2)) begin
          assert (!ends_pass(s1_rel));
        end
        if (pos_valid[1] && (!waiting_q || since_q < 13'd3)) begin
          assert (pos_neg_s2 || !(pos_far_s2 || {1'b0, pos_rel_s2} >= {1'b0, end_rel} - 1'b1));
        end
        if (pos_valid[2] && (!waiting_q || since_q < 13'd4)) begin
          assert (!pos_past_s3 && !(pos_hit_s3 != 5'd0 && pos_first_hit_s3 == last_pass &&
                  pos_hit_offset == range - 1'b1));
        end
        if (pos_valid[3] && (!waiting_q || since_q < 13'd5)) begin
          assert (!pos_past_s4 && !(pos_inrange_s4 && pos_pass_s4 == last_pass &&
                  pos_index_s4 == range - 1'b1));
        end
        for (k = 0; k < 3; k = k + 1) begin
          if (pos_valid[4+k] && (!waiting_q || since_q < 6 + k)) begin
            assert (!pos_past_late[k] && !(pos_inrange_late[k] && pos_last_late[k] && pos_end_late[k]));
          end
          if ((!waiting_q || since_q < 9 + k)) begin
            assert (!cv_past[k] && !(cv_valid[k] && cv_last[k] && cv_end[k]));
          end
          if (ed_valid[k] && (!waiting_q || since_q < 12 + k)) begin
            assert (!ed_past[k] && !(ed_last[k] && ed_end[k]));
          end
        end
      end
`endif
    end
  end

endmodule
