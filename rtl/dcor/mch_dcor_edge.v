// Edge search of the double correlator's last pass. As the curve streams it tracks the
// peak over the peak region, the right edge (restarted whenever the peak moves) and the first
// threshold crossing for the hold, and keeps the first and last passes' own-term bit lengths
// at the peak. After the pass a backward scan of the stored curve, one word of two positions
// per cycle, finds the left edge. An edge search that ends without a crossing takes its span
// limit, and each edge says whether its search was cut short of that limit instead: the left
// scan by index 0, the right search by the end of the last pass.
module mch_dcor_edge (
    clk,
    rst_n,
    edge_flush,
    edge_stream,
    edge_prep,
    edge_scan,
    edge_in_curve,
    edge_in_past,
    edge_in_last,
    edge_in_end,
    edge_in_index,
    edge_in_index_span,
    edge_in_value,
    edge_in_own_first,
    edge_in_own_last,
    edge_x,
    edge_y,
    edge_thr_det,
    edge_span,
    edge_pairs,
    edge_first_pass,
    edge_first_index,
    edge_region_low,
    edge_region_high,
    edge_scan_data,
    edge_scan_valid,
    edge_scan_addr,
    edge_prep_ready,
    edge_hold,
    edge_pass_done,
    edge_have_peak,
    edge_peak,
    edge_own_first,
    edge_own_last,
    edge_right,
    edge_right_cut,
    edge_left_found,
    edge_left,
    edge_left_cut
);

  `include "mch_all.vh"
  `include "mch_acq.vh"

  localparam integer YDelay = 2;
  localparam integer IdxW = MCH_ACQ_IDX_W;
  localparam integer FracW = MCH_ACQ_FRAC_REG_W;
  localparam integer OwnW = MCH_ACQ_E0_W;

  input wire clk;
  input wire rst_n;
  input wire edge_flush;
  input wire edge_stream;
  input wire edge_prep;
  input wire edge_scan;
  input wire edge_in_curve;
  input wire edge_in_past;
  input wire edge_in_last;
  input wire edge_in_end;
  input wire [IdxW-1:0] edge_in_index;
  input wire [IdxW-1:0] edge_in_index_span;
  input wire [MCH_ACQ_T_W-1:0] edge_in_value;
  input wire [OwnW-1:0] edge_in_own_first;
  input wire [OwnW-1:0] edge_in_own_last;
  input wire [FracW-1:0] edge_x;
  input wire [FracW-1:0] edge_y;
  input wire [MCH_ACQ_T_W-1:0] edge_thr_det;
  input wire [MCH_SPAN_W-1:0] edge_span;
  input wire [MCH_PAIRS_W-1:0] edge_pairs;
  input wire [MCH_ACQ_PASS_W-1:0] edge_first_pass;
  input wire [IdxW-1:0] edge_first_index;
  input wire [IdxW-1:0] edge_region_low;
  input wire [IdxW-1:0] edge_region_high;
  input wire [2*MCH_ACQ_T_W-1:0] edge_scan_data;
  output wire edge_scan_valid;
  output wire [MCH_ACQ_CURVE_AW-1:0] edge_scan_addr;
  output wire edge_prep_ready;
  output wire edge_hold;
  output wire edge_pass_done;
  output wire edge_have_peak;
  output wire [MCH_ACQ_T_W-1:0] edge_peak;
  output wire [OwnW-1:0] edge_own_first;
  output wire [OwnW-1:0] edge_own_last;
  output wire [IdxW-1:0] edge_right;
  output wire edge_right_cut;
  output wire edge_left_found;
  output wire [IdxW-1:0] edge_left;
  output wire edge_left_cut;

  // curve stream E0 .. E2
  reg e0_valid;
  reg e0_past;
  reg e0_last;
  reg e0_end;
  reg [IdxW-1:0] e0_index;
  reg [IdxW-1:0] e0_index_span;
  reg [MCH_ACQ_T_W-1:0] e0_value;
  reg [OwnW-1:0] e0_own_first;
  reg [OwnW-1:0] e0_own_last;
  reg [YDelay-1:0] ed_valid;
  reg [YDelay-1:0] ed_past;
  reg [YDelay-1:0] ed_region;
  reg [YDelay-1:0] ed_last;
  reg [YDelay-1:0] ed_end;
  reg [IdxW-1:0] ed_index[0:YDelay-1];
  reg [IdxW-1:0] ed_index_span[0:YDelay-1];
  reg [MCH_ACQ_T_W-1:0] ed_value[0:YDelay-1];
  reg [OwnW-1:0] ed_own_first[0:YDelay-1];
  reg [OwnW-1:0] ed_own_last[0:YDelay-1];
  reg [2*FracW-1:0] ymul_high_e1;
  // Only the upper half of each low partial product is used.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*FracW-1:0] ymul_low_e1;
  reg [2*FracW-1:0] xmul_low_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MCH_ACQ_T_W-1:0] yfrac_e2;

  // peak, right edge and hold
  reg have_peak_q;
  reg [MCH_ACQ_T_W-1:0] peak_q;
  reg [IdxW-1:0] peak_idx_q;
  reg [IdxW-1:0] peak_idx_span_q;
  reg [OwnW-1:0] peak_own_first_q;
  reg [OwnW-1:0] peak_own_last_q;
  reg [MCH_ACQ_T_W-1:0] thr_right_q;
  reg right_found_q;
  reg right_cut_q;
  reg [IdxW-1:0] right_q;
  reg hold_sent_q;
  reg hold_valid_q;
  reg pass_done;

  // left scan
  reg [2*FracW-1:0] xmul_high_q;
  reg [MCH_ACQ_T_W-1:0] thr_left_q;
  reg [2:0] prep_count_q;
  reg [IdxW-1:0] scan_low_q;
  reg scan_clamped_q;
  reg [MCH_ACQ_CURVE_AW-1:0] scan_addr_q;
  reg [MCH_ACQ_CURVE_AW-1:0] scan_stop_q;
  reg scan_issue_q;
  reg scan_valid_q;
  reg [MCH_ACQ_CURVE_AW-1:0] scan_req_addr_q;
  reg [1:0] sr_valid;
  reg [MCH_ACQ_CURVE_AW-1:0] sr_addr[0:1];
  reg [1:0] sr_lastword;
  reg hit_valid_q;
  reg hit_high_q;
  reg hit_low_q;
  reg hit_lastword_q;
  reg [MCH_ACQ_CURVE_AW-1:0] hit_addr_q;
  reg left_found_q;
  reg left_crossed_q;
  reg [IdxW-1:0] left_q;

  integer stage;

  // edge pipeline: y fraction of every curve value of the last pass
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e0_valid <= 1'b0;
      ed_valid <= {YDelay{1'b0}};
    end else if (edge_flush) begin
      e0_valid <= 1'b0;
      ed_valid <= {YDelay{1'b0}};
    end else begin
      e0_valid <= edge_in_curve || edge_in_past;
      ed_valid <= {ed_valid[YDelay-2:0], e0_valid};
    end
  end

  always @(posedge clk) begin
    e0_past <= edge_in_past && !edge_in_curve;
    e0_last <= edge_in_last;
    e0_end <= edge_in_end;
    e0_index <= edge_in_index;
    e0_index_span <= edge_in_index_span;
    e0_value <= edge_in_value;
    e0_own_first <= edge_in_own_first;
    e0_own_last <= edge_in_own_last;
    ymul_high_e1 <= edge_y * e0_value[MCH_ACQ_T_W-1:16];
    ymul_low_e1 <= edge_y * e0_value[15:0];
    yfrac_e2 <= ymul_high_e1 + {16'd0, ymul_low_e1[2*FracW-1:16]};
    ed_past <= {ed_past[YDelay-2:0], e0_past};
    ed_region <= {
      ed_region[YDelay-2:0], (e0_index >= edge_region_low) && (e0_index <= edge_region_high)
    };
    ed_last <= {ed_last[YDelay-2:0], e0_last};
    ed_end <= {ed_end[YDelay-2:0], e0_end};
    ed_index[0] <= e0_index;
    ed_index_span[0] <= e0_index_span;
    ed_value[0] <= e0_value;
    ed_own_first[0] <= e0_own_first;
    ed_own_last[0] <= e0_own_last;
    for (stage = 1; stage < YDelay; stage = stage + 1) begin
      ed_index[stage] <= ed_index[stage-1];
      ed_index_span[stage] <= ed_index_span[stage-1];
      ed_value[stage] <= ed_value[stage-1];
      ed_own_first[stage] <= ed_own_first[stage-1];
      ed_own_last[stage] <= ed_own_last[stage-1];
    end
  end

  // peak, right edge and hold on the last pass
  wire e2_valid;
  wire e2_curve;
  wire [MCH_ACQ_T_W-1:0] e2_value;
  wire [IdxW-1:0] e2_index;

  assign e2_valid = ed_valid[YDelay-1] && edge_stream;
  assign e2_curve = e2_valid && !ed_past[YDelay-1] && ed_last[YDelay-1];
  assign e2_value = ed_value[YDelay-1];
  assign e2_index = ed_index[YDelay-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_peak_q <= 1'b0;
      peak_q <= {MCH_ACQ_T_W{1'b0}};
      peak_idx_q <= {IdxW{1'b0}};
      peak_idx_span_q <= {IdxW{1'b0}};
      peak_own_first_q <= {OwnW{1'b0}};
      peak_own_last_q <= {OwnW{1'b0}};
      thr_right_q <= {MCH_ACQ_T_W{1'b0}};
      right_found_q <= 1'b0;
      right_cut_q <= 1'b0;
      right_q <= {IdxW{1'b0}};
      hold_sent_q <= 1'b0;
      hold_valid_q <= 1'b0;
      pass_done <= 1'b0;
    end else if (edge_flush) begin
      have_peak_q <= 1'b0;
      peak_q <= {MCH_ACQ_T_W{1'b0}};
      right_found_q <= 1'b0;
      right_cut_q <= 1'b0;
      hold_sent_q <= 1'b0;
      hold_valid_q <= 1'b0;
      pass_done <= 1'b0;
    end else begin
      hold_valid_q <= 1'b0;
      pass_done <= 1'b0;
      if (e2_curve) begin
        if (!hold_sent_q && (e2_value >= edge_thr_det)) begin
          hold_sent_q  <= 1'b1;
          hold_valid_q <= 1'b1;
        end
        if (ed_region[YDelay-1] && (!have_peak_q || (e2_value > peak_q))) begin
          have_peak_q <= 1'b1;
          peak_q <= e2_value;
          peak_idx_q <= e2_index;
          peak_idx_span_q <= ed_index_span[YDelay-1];
          peak_own_first_q <= ed_own_first[YDelay-1];
          peak_own_last_q <= ed_own_last[YDelay-1];
          thr_right_q <= yfrac_e2;
          right_found_q <= 1'b0;
          right_cut_q <= 1'b0;
        end else if (have_peak_q && !right_found_q) begin
          // span limit, also when a jump in the beat times skipped ip + span itself
          if (e2_index >= peak_idx_span_q) begin
            right_found_q <= 1'b1;
            right_q <= peak_idx_span_q;
          end else if (e2_value < thr_right_q) begin
            right_found_q <= 1'b1;
            right_q <= e2_index;
          end
        end
      end
      if (e2_valid && !pass_done && (ed_past[YDelay-1] ||
                                     (ed_last[YDelay-1] && ed_end[YDelay-1]))) begin
        pass_done <= 1'b1;
      end
      // the pass ended before ip + span, so the right search was cut
      if (pass_done && !right_found_q) begin
        right_found_q <= 1'b1;
        right_cut_q <= 1'b1;
        right_q <= peak_idx_span_q;
      end
    end
  end

  // left scan from the peak down to max(peak - span, 0)
  always @(posedge clk) begin
    xmul_high_q <= edge_x * peak_q[MCH_ACQ_T_W-1:16];
    xmul_low_q  <= edge_x * peak_q[15:0];
    thr_left_q  <= xmul_high_q + {16'd0, xmul_low_q[2*FracW-1:16]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_count_q <= 3'd0;
      scan_issue_q <= 1'b0;
      scan_addr_q <= {MCH_ACQ_CURVE_AW{1'b0}};
      scan_stop_q <= {MCH_ACQ_CURVE_AW{1'b0}};
      scan_low_q <= {IdxW{1'b0}};
      scan_clamped_q <= 1'b0;
      scan_valid_q <= 1'b0;
      scan_req_addr_q <= {MCH_ACQ_CURVE_AW{1'b0}};
    end else begin
      scan_valid_q <= 1'b0;
      if (edge_prep) begin
        if (prep_count_q != 3'd3) begin
          prep_count_q <= prep_count_q + 1'b1;
        end
        scan_low_q <= span_below(peak_idx_q);
        scan_clamped_q <= peak_idx_q < {2'b00, edge_span};
        scan_addr_q <= peak_idx_sub_one(peak_idx_q);
        scan_stop_q <= scan_word(span_below(peak_idx_q));
        scan_issue_q <= 1'b1;
      end else begin
        prep_count_q <= 3'd0;
      end
      if (edge_scan && scan_issue_q && !left_found_q) begin
        scan_valid_q <= 1'b1;
        scan_req_addr_q <= scan_addr_q;
        if (scan_addr_q == scan_stop_q) begin
          scan_issue_q <= 1'b0;
        end else begin
          scan_addr_q <= scan_addr_q - 1'b1;
        end
      end
      if (!edge_scan && !edge_prep) begin
        scan_issue_q <= 1'b0;
      end
    end
  end

  // A curve index is below 2^13, and its low bit selects the entry inside the word.
  /* verilator lint_off UNUSEDSIGNAL */
  function [MCH_ACQ_CURVE_AW-1:0] scan_word;
    input [IdxW-1:0] index;
    begin
      scan_word = index[MCH_ACQ_CURVE_AW:1];
    end
  endfunction

  // The peak region starts at index 1 or later, so the word below the peak never wraps.
  function [MCH_ACQ_CURVE_AW-1:0] peak_idx_sub_one;
    input [IdxW-1:0] index;
    reg [IdxW-1:0] below;
    begin
      below = index - 1'b1;
      peak_idx_sub_one = below[MCH_ACQ_CURVE_AW:1];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [IdxW-1:0] span_below;
    input [IdxW-1:0] index;
    reg [IdxW:0] difference;
    begin
      difference = {1'b0, index} - {3'b000, edge_span};
      span_below = difference[IdxW] ? {IdxW{1'b0}} : difference[IdxW-1:0];
    end
  endfunction

  // scan results, checked in arrival order; a word past the first hit is ignored
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_valid <= 2'b00;
      sr_lastword <= 2'b00;
      hit_valid_q <= 1'b0;
      hit_high_q <= 1'b0;
      hit_low_q <= 1'b0;
      hit_lastword_q <= 1'b0;
      hit_addr_q <= {MCH_ACQ_CURVE_AW{1'b0}};
      left_found_q <= 1'b0;
      left_crossed_q <= 1'b0;
      left_q <= {IdxW{1'b0}};
    end else if (edge_flush || edge_prep) begin
      sr_valid <= 2'b00;
      hit_valid_q <= 1'b0;
      left_found_q <= 1'b0;
      left_crossed_q <= 1'b0;
    end else begin
      sr_valid <= {sr_valid[0], scan_valid_q};
      sr_lastword <= {sr_lastword[0], scan_valid_q && (scan_req_addr_q == scan_stop_q)};
      hit_valid_q <= sr_valid[1] && !left_found_q;
      hit_high_q <= scan_below(
          {1'b0, sr_addr[1], 1'b1}, edge_scan_data[2*MCH_ACQ_T_W-1:MCH_ACQ_T_W]
      );
      hit_low_q <= scan_below({1'b0, sr_addr[1], 1'b0}, edge_scan_data[MCH_ACQ_T_W-1:0]);
      hit_lastword_q <= sr_lastword[1];
      hit_addr_q <= sr_addr[1];
      if (hit_valid_q && !left_found_q) begin
        if (hit_high_q) begin
          left_found_q <= 1'b1;
          left_crossed_q <= 1'b1;
          left_q <= {1'b0, hit_addr_q, 1'b1};
        end else if (hit_low_q) begin
          left_found_q <= 1'b1;
          left_crossed_q <= 1'b1;
          left_q <= {1'b0, hit_addr_q, 1'b0};
        end else if (hit_lastword_q) begin
          left_found_q <= 1'b1;
          left_q <= scan_low_q;
        end
      end
    end
  end

  always @(posedge clk) begin
    sr_addr[0] <= scan_req_addr_q;
    sr_addr[1] <= sr_addr[0];
  end

  // a scanned entry, zero where the last pass's stream never delivered it
  function [MCH_ACQ_T_W-1:0] scan_value;
    input [IdxW-1:0] position;
    input [MCH_ACQ_T_W-1:0] value;
    begin
      if ((edge_first_pass != edge_pairs - 1'b1) || (position >= edge_first_index)) begin
        scan_value = value;
      end else begin
        scan_value = {MCH_ACQ_T_W{1'b0}};
      end
    end
  endfunction

  // a candidate position that holds a value below the left threshold
  function scan_below;
    input [IdxW-1:0] position;
    input [MCH_ACQ_T_W-1:0] value;
    begin
      scan_below = (position < peak_idx_q) && (position >= scan_low_q) &&
          (scan_value(position, value) < thr_left_q);
    end
  endfunction

  assign edge_scan_valid = scan_valid_q;
  assign edge_scan_addr = scan_req_addr_q;
  assign edge_prep_ready = prep_count_q == 3'd3;
  assign edge_hold = hold_valid_q;
  assign edge_pass_done = pass_done;
  assign edge_have_peak = have_peak_q;
  assign edge_peak = peak_q;
  assign edge_own_first = peak_own_first_q;
  assign edge_own_last = peak_own_last_q;
  assign edge_right = right_q;
  assign edge_right_cut = right_cut_q;
  assign edge_left_found = left_found_q;
  assign edge_left = left_q;
  assign edge_left_cut = scan_clamped_q && !left_crossed_q;

endmodule
