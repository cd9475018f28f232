// Bound checker of the double correlator: window life cycle, one hold and one decision per arm,
// and every decision against a curve and lag record rebuilt from the beats at the unit's ports
module mch_dcor_chk (
    clk,
    rst_n,
    dcor_met_valid,
    dcor_met_time,
    dcor_met_first,
    dcor_met_metric,
    dcor_met_lags,
    dcor_arm_valid,
    dcor_arm_ctx,
    dcor_arm_open,
    dcor_arm_late,
    dcor_arm_lead,
    dcor_abort_valid,
    dcor_abort_ctx,
    dcor_rec_valid,
    dcor_rec_data,
    dcor_hold_valid,
    dcor_dec_valid,
    dcor_dec_found,
    dcor_dec_timing,
    dcor_dec_peak,
    dcor_dec_lags,
    dcor_dec_flags,
    state_q,
    beat_valid_s1,
    beat_first_s1,
    curve_scan_valid,
    lag_scan_valid_q
);

  `include "mch_all.vh"
  `include "mch_acq.vh"

  localparam integer Entries = 1 << (MCH_ACQ_CURVE_AW + 1);
  localparam integer History = 1024;
  localparam integer LagEntries = 4096;

  input wire clk;
  input wire rst_n;
  input wire dcor_met_valid;
  input wire [MCH_TIME_W-1:0] dcor_met_time;
  input wire dcor_met_first;
  input wire [MCH_MET_W-1:0] dcor_met_metric;
  input wire [3*MCH_CPLX_W-1:0] dcor_met_lags;
  input wire dcor_arm_valid;
  input wire [MCH_CTX_W-1:0] dcor_arm_ctx;
  input wire [MCH_TIME_W-1:0] dcor_arm_open;
  input wire dcor_arm_late;
  input wire [MCH_ARM_LEAD_W-1:0] dcor_arm_lead;
  input wire dcor_abort_valid;
  input wire [MCH_CTX_W-1:0] dcor_abort_ctx;
  input wire dcor_rec_valid;
  input wire [MCH_CTX_REC_W-1:0] dcor_rec_data;
  input wire dcor_hold_valid;
  input wire dcor_dec_valid;
  input wire dcor_dec_found;
  input wire [MCH_TIME_W-1:0] dcor_dec_timing;
  input wire [MCH_PEAK_W-1:0] dcor_dec_peak;
  input wire [3*2*MCH_LAGACC_W-1:0] dcor_dec_lags;
  input wire [MCH_FLAGS_W-1:0] dcor_dec_flags;
  input wire [3:0] state_q;
  input wire beat_valid_s1;
  input wire beat_first_s1;
  input wire curve_scan_valid;
  input wire lag_scan_valid_q;

  localparam [3:0] StIdle = 4'd0;
  localparam [3:0] StArm = 4'd1;
  localparam [3:0] StSetup = 4'd2;
  localparam [3:0] StScan = 4'd6;
  localparam [3:0] StLag = 4'd8;
  localparam [3:0] StFinish = 4'd9;

  reg [1:0] decisions;
  reg [1:0] holds;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decisions <= 2'd0;
      holds <= 2'd0;
    end else if (dcor_arm_valid) begin
      decisions <= 2'd0;
      holds <= 2'd0;
    end else begin
      if (dcor_dec_valid && decisions != 2'd3) decisions <= decisions + 1'b1;
      if (dcor_hold_valid && holds != 2'd3) holds <= holds + 1'b1;
    end
  end

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !dcor_dec_valid && !dcor_hold_valid);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_q <= StFinish);

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) decisions <= 2'd1);

  a_one_hold :
  assert property (@(posedge clk) disable iff (!rst_n) holds <= 2'd1);

  a_hold_before_decision :
  assert property (@(posedge clk) disable iff (!rst_n) dcor_hold_valid |-> decisions == 2'd0);

  a_decision_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dcor_dec_valid |-> state_q == StIdle);

  // the detector's latency covers the setup, so a first beat never meets it
  a_setup_before_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == StArm || state_q == StSetup) |-> !(beat_valid_s1 && beat_first_s1));

  // a read never lands after the window closed
  a_scan_in_scan :
  assert property (@(posedge clk) disable iff (!rst_n) curve_scan_valid |-> state_q == StScan);

  a_lag_read_in_lag :
  assert property (@(posedge clk) disable iff (!rst_n) lag_scan_valid_q |-> state_q == StLag);

  a_timeout_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    dcor_dec_valid && !dcor_dec_found |-> dcor_dec_timing == 0 && dcor_dec_lags == 0);

  a_decision_known :
  assert property (@(posedge clk) disable iff (!rst_n) dcor_dec_valid |-> !$isunknown(
      {dcor_dec_found, dcor_dec_timing, dcor_dec_peak, dcor_dec_lags, dcor_dec_flags}
  ));

  // Own view of the window: configuration from the record, the second correlation of the beats,
  // the curve with pass 0's own-term bit length per index, and the last pass's peak and right edge
  function automatic int bit_length(longint value);
    int length = 0;
    while (value > 0) begin
      value = value >>> 1;
      length++;
    end
    return length;
  endfunction

  function automatic longint frac_of(longint fraction, longint value);
    return fraction * (value >>> 16) + ((fraction * (value & 64'hFFFF)) >>> 16);
  endfunction

  bit armed;
  bit configured;
  bit started;
  bit jumped;
  bit late;
  bit [MCH_CTX_W-1:0] ctx;
  longint opening;
  int lead;
  int n;
  int cp;
  int searched;
  int pairs;
  longint delta;
  int span;
  int length;
  longint edge_x;
  longint edge_y;
  int backoff;
  longint thr_det;
  int allowance;
  int early;
  longint base;

  longint beats;
  longint last_time;
  longint sum;
  longint metric_history[History];
  longint product_history[History];
  longint curve[Entries];
  int curve_pass[Entries];
  int first_bits[Entries];
  longint lag_sum[LagEntries][6];
  int lag_pass[LagEntries];

  bit have_peak;
  longint peak;
  int peak_index;
  int peak_first_bits;
  int peak_last_bits;
  bit right_found;
  int right_index;
  int last_index;
  bit pass_ended;
  longint cycle;
  longint end_cycle;

  always @(posedge clk or negedge rst_n) begin
    longint rel;
    longint metric_value;
    longint delayed;
    longint product;
    longint term;
    longint value;
    int pass;
    int index;
    int half;
    int size_coef;
    int cp_coef;
    longint start;
    int win;
    int entry;
    longint part;
    if (!rst_n) begin
      armed <= 1'b0;
      configured <= 1'b0;
      started <= 1'b0;
      pass_ended <= 1'b0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (dcor_arm_valid) begin
        armed <= 1'b1;
        configured <= 1'b0;
        started <= 1'b0;
        jumped <= 1'b0;
        pass_ended <= 1'b0;
        have_peak <= 1'b0;
        right_found <= 1'b0;
        last_index <= -1;
        ctx <= dcor_arm_ctx;
        opening <= longint'(dcor_arm_open);
        late <= dcor_arm_late;
        lead <= int'(dcor_arm_lead);
        for (int i = 0; i < Entries; i++) curve_pass[i] <= -1;
        for (int i = 0; i < LagEntries; i++) lag_pass[i] <= -1;
      end else if (dcor_abort_valid && dcor_abort_ctx == ctx) begin
        armed <= 1'b0;
      end else if (dcor_dec_valid) begin
        armed <= 1'b0;
      end else if (armed) begin
        if (dcor_rec_valid && !configured) begin
          // descriptor and shadow words as the configuration table gives them
          n = 1 << int'(dcor_rec_data[MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W]);
          cp = int'(dcor_rec_data[MCH_DESC_CP_LSB+:12]);
          win = int'(dcor_rec_data[MCH_DESC_WIN_LSB+:12]);
          pairs = int'(dcor_rec_data[MCH_DESC_PAIRS_LSB+:MCH_PAIRS_W]);
          if (pairs == 0) pairs = 1;
          if (pairs > 5) pairs = 5;
          delta = longint'(dcor_rec_data[MCH_DESC_SPACING_LSB+:MCH_SPACING_W]) * (n + cp);
          start = longint'(dcor_rec_data[MCH_DESC_START_LSB+:MCH_TIME_W]);
          edge_x = longint'(dcor_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_EDGE_X+:16]);
          edge_y = longint'(dcor_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_EDGE_Y+:16]);
          size_coef = int'($signed(dcor_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_BACKOFF+:16]));
          cp_coef = int'($signed(dcor_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_BACKOFF+16+:16]));
          backoff = int'((longint'(size_coef) * n + 4 * longint'(cp_coef) * cp + 32768) >>> 16);
          span = int'(dcor_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_SPAN+:MCH_SPAN_W]);
          if (span == 0 || span > n / 2 + cp) span = n / 2 + cp;
          thr_det = longint'(dcor_rec_data[MCH_CTX_SHD_LSB+32*MCH_SHD_THRESH+:MCH_ACQ_THRESH_W]) *
              pairs * (cp / 2);
          searched = int'((start + win - opening) & 12'hFFF);
          length = searched + 2 * span + (searched & 1);
          base = opening - span;
          allowance = cp < span - 1 ? cp : span - 1;
          early = lead + MCH_REACH_EARLY < cp / 2 ? lead + MCH_REACH_EARLY : cp / 2;
          configured <= 1'b1;
        end

        if (dcor_met_valid && (started || dcor_met_first)) begin
          if (dcor_met_first) begin
            beats = 0;
            sum = 0;
          end else if (longint'(dcor_met_time) != last_time + 1) begin
            // skipped positions keep stale RAM contents, which this view does not follow
            jumped <= 1'b1;
          end
          started <= 1'b1;
          last_time = longint'(dcor_met_time);

          // second correlation over the last CP/2 beats
          half = cp / 2;
          metric_value = longint'(dcor_met_metric);
          delayed = beats >= half ? metric_history[(beats-half)%History] : 0;
          product = (metric_value * delayed) >>> 16;
          sum += product - (beats >= half ? product_history[(beats-half)%History] : 0);
          metric_history[beats%History] = metric_value;
          product_history[beats%History] = product;
          beats++;

          // pass and curve index of the position
          rel = longint'(dcor_met_time) - base;
          if (rel >= 0) begin
            pass = pairs > 1 ? int'(rel / delta) : 0;
            index = pairs > 1 ? int'(rel % delta) : int'(rel);
            if (pass > pairs - 1 || (pass == pairs - 1 && index >= length - 1)) begin
              if (!pass_ended) end_cycle <= cycle;
              pass_ended <= 1'b1;
            end
            if (pass < pairs && index < length) begin
              term = sum;
              if (pass > 0 && curve_pass[index] == pass - 1) begin
                value = (curve[index] + term) & 64'hFFFF_FFFF;
              end else begin
                value = term;
                first_bits[index] = 0;
              end
              if (pass == 0) first_bits[index] = bit_length(term);
              curve[index] = value;
              curve_pass[index] <= pass;

              // lag record from the peak region's first index span - g to the window's last one
              entry = index - (span - allowance);
              if (entry >= 0 && index <= span + searched - 1) begin
                for (int p = 0; p < 6; p++) begin
                  part = longint'($signed(dcor_met_lags[16*p+:16]));
                  lag_sum[entry][p] = pass > 0 && lag_pass[entry] == pass - 1 ? lag_sum[entry][p] + part : part;
                end
                lag_pass[entry] <= pass;
              end

              if (pass == pairs - 1) begin
                last_index <= index;
                if (index >= span - allowance && index <= span + searched - 1 + allowance &&
                    (!have_peak || value > peak)) begin
                  have_peak <= 1'b1;
                  peak <= value;
                  peak_index <= index;
                  peak_first_bits <= first_bits[index];
                  peak_last_bits <= bit_length(term);
                  right_found <= 1'b0;
                end else if (have_peak && !right_found && index > peak_index &&
                             index <= peak_index + span && value < frac_of(edge_y, peak)) begin
                  right_found <= 1'b1;
                  right_index <= index;
                end
              end
            end
          end
        end
      end
    end
  end

  // every decision against the own view, in the cycle it leaves
  int decisions_checked;

  always @(posedge clk or negedge rst_n) begin
    int left;
    int right;
    int floor_index;
    int decided;
    int lag;
    int spread;
    int bound;
    int read_entry;
    longint limit;
    longint value;
    longint peak_word;
    longint expected_part;
    bit above;
    bit left_found;
    bit left_usable;
    bit right_usable;
    bit clamp;
    bit lags_match;
    bit found;
    if (!rst_n) begin
      decisions_checked <= 0;
    end else if (dcor_dec_valid && armed && configured && started && !jumped) begin
      decisions_checked <= decisions_checked + 1;
      peak_word = have_peak ? peak / (8 * pairs * cp) : 0;
      if (peak_word > 16'hFFFF) peak_word = 16'hFFFF;
      above = have_peak && peak >= thr_det;
      found = 1'b0;
      lag = 0;
      decided = 0;
      left_usable = 1'b0;
      right_usable = 1'b0;
      if (above) begin
        floor_index = peak_index - span > 0 ? peak_index - span : 0;
        left = floor_index;
        left_found = 1'b0;
        limit = frac_of(edge_x, peak);
        for (int i = peak_index - 1; i >= floor_index; i--) begin
          value = curve_pass[i] == pairs - 1 ? curve[i] : 0;
          if (value < limit) begin
            left = i;
            left_found = 1'b1;
            break;
          end
        end
        right = right_found ? right_index : peak_index + span;
        decided = ((left + right) >>> 1) - backoff;
        lag = decided - span;
        spread = peak_first_bits - peak_last_bits;
        // A search without an edge stands at its span limit, unless the left scan was clamped at index 0
        // or the last pass delivered nothing up to ip + span; either refuses the window.
        left_usable = left_found || peak_index - span >= 0;
        right_usable = right_found || last_index >= peak_index + span;
        found = left_usable && right_usable && lag >= -(early + cp / 2) && lag <= searched - 1 &&
            (pairs == 1 || (spread <= MCH_PASS_SPREAD && -spread <= MCH_PASS_SPREAD));
      end

      // lags read at max(j, -g), record entry j + g; window_clamp below the record
      clamp = found && lag < -allowance;
      read_entry = (lag < -allowance ? -allowance : lag) + allowance;
      lags_match = 1'b1;
      if (found) begin
        for (int p = 0; p < 6; p++) begin
          expected_part = lag_pass[read_entry] >= 0 ? lag_sum[read_entry][p] : 0;
          if (longint'($signed(dcor_dec_lags[MCH_LAGACC_W*p+:MCH_LAGACC_W])) != expected_part) lags_match = 1'b0;
        end
      end

      a_decision_found :
      assert (dcor_dec_found == found)
      else
        $error(
            "dcor: found %0d, expected %0d (peak %0d at %0d, edges %0d/%0d at %0d and %0d, lag index %0d, own terms %0d and %0d)",
            dcor_dec_found,
            found,
            peak,
            peak_index,
            left_usable,
            right_usable,
            left,
            right,
            lag,
            peak_first_bits,
            peak_last_bits
        );

      a_decision_timing :
      assert (!found || longint'(dcor_dec_timing) == base + (pairs - 1) * delta + decided - (n - 1))
      else
        $error(
            "dcor: timing %0d, expected %0d", dcor_dec_timing, base + (pairs - 1) * delta + decided - (n - 1)
        );

      a_decision_flags :
      assert (dcor_dec_flags[MCH_FLAG_WINDOW_CLAMP] == clamp && dcor_dec_flags[0] == late)
      else $error("dcor: flags %0h, lag index %0d, peak allowance %0d", dcor_dec_flags, lag, allowance);

      a_decision_lags :
      assert (found != dcor_dec_found || lags_match)
      else $error("dcor: lags %0h not those of record entry %0d (lag index %0d)", dcor_dec_lags, read_entry, lag);

      a_decision_peak :
      assert (longint'(dcor_dec_peak) == peak_word)
      else $error("dcor: peak word %0h, expected %0h", dcor_dec_peak, peak_word);

      // the decision leaves 51 to max(span/2 + 36, 51) cycles after the end beat
      bound = span / 2 + 36 > 51 ? span / 2 + 36 : 51;
      a_decision_after_end :
      assert (pass_ended && cycle - end_cycle >= 51 && cycle - end_cycle <= bound)
      else $error("dcor: decision %0d cycles after the end beat, bounds 51 to %0d", cycle - end_cycle, bound);
    end
  end

  // the record is in before the first beat
  a_configured_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed && dcor_met_valid && dcor_met_first |-> configured);

endmodule
