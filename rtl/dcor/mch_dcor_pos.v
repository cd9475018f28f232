// Position of each beat in the window geometry: rel = time - B, the pass it falls in, its
// curve index, and the masks that tell which stored positions the stream already delivered.
// Outputs leave seven cycles after the beat, in step with the second correlation.
module mch_dcor_pos (
    clk,
    rst_n,
    pos_flush,
    pos_in_valid,
    pos_in_time,
    pos_base,
    pos_end_rel,
    pos_pass_base,
    pos_pairs,
    pos_range,
    pos_span,
    pos_win_end,
    pos_win_last,
    pos_lag_low,
    pos_out_valid,
    pos_out_past,
    pos_out_inrange,
    pos_out_record,
    pos_out_last,
    pos_out_pass_zero,
    pos_out_end,
    pos_out_old_ok,
    pos_out_curve_start,
    pos_out_lag_start,
    pos_out_lag_last,
    pos_out_index,
    pos_out_index_span,
    pos_out_lag_index,
    pos_first_pass,
    pos_first_index
);

  `include "mch_all.vh"
  `include "mch_acq.vh"

  localparam integer Passes = MCH_PAIRS_MAX;
  localparam integer IdxW = MCH_ACQ_IDX_W;
  localparam integer RelW = MCH_ACQ_REL_W;
  localparam integer DposW = MCH_ACQ_DELTA_POS_W;
  localparam integer PassW = MCH_ACQ_PASS_W;

  input wire clk;
  input wire rst_n;
  input wire pos_flush;
  input wire pos_in_valid;
  input wire [MCH_TIME_W-1:0] pos_in_time;
  input wire [MCH_TIME_W-1:0] pos_base;
  input wire [RelW-1:0] pos_end_rel;
  input wire [Passes*DposW-1:0] pos_pass_base;
  input wire [MCH_PAIRS_W-1:0] pos_pairs;
  input wire [IdxW-1:0] pos_range;
  input wire [MCH_SPAN_W-1:0] pos_span;
  input wire [IdxW-1:0] pos_win_end;
  input wire [IdxW-1:0] pos_win_last;
  input wire [IdxW-1:0] pos_lag_low;
  output wire pos_out_valid;
  output wire pos_out_past;
  output wire pos_out_inrange;
  output wire pos_out_record;
  output wire pos_out_last;
  output wire pos_out_pass_zero;
  output wire pos_out_end;
  output wire pos_out_old_ok;
  output wire pos_out_curve_start;
  output wire pos_out_lag_start;
  output wire pos_out_lag_last;
  output wire [IdxW-1:0] pos_out_index;
  output wire [IdxW-1:0] pos_out_index_span;
  output wire [MCH_ACQ_LAG_AW:0] pos_out_lag_index;
  output wire [PassW-1:0] pos_first_pass;
  output wire [IdxW-1:0] pos_first_index;

  reg [6:0] valid_pipe;
  reg [32:0] low_s1;
  reg [MCH_TIME_W-33:0] time_high_s1;
  reg neg_s2;
  reg far_s2;
  reg [RelW-1:0] rel_s2;
  reg past_s3;
  reg outside_s3;
  reg [RelW:0] offset_s3[0:Passes-1];
  reg past_s4;
  reg inrange_s4;
  reg [PassW-1:0] pass_s4;
  reg [IdxW-1:0] index_s4;
  reg past_s5;
  reg inrange_s5;
  reg record_s5;
  reg last_s5;
  reg pass_zero_s5;
  reg end_s5;
  reg old_ok_s5;
  reg curve_start_s5;
  reg lag_start_s5;
  reg lag_last_s5;
  reg [IdxW-1:0] index_s5;
  reg [IdxW-1:0] index_span_s5;
  reg [IdxW-1:0] lag_index_s5;
  reg [1:0] past_delay_q;
  reg [1:0] inrange_delay_q;
  reg [1:0] record_delay_q;
  reg [1:0] last_delay_q;
  reg [1:0] pass_zero_delay_q;
  reg [1:0] end_delay_q;
  reg [1:0] old_ok_delay_q;
  reg [1:0] curve_start_delay_q;
  reg [1:0] lag_start_delay_q;
  reg [1:0] lag_last_delay_q;
  reg [IdxW-1:0] index_delay_q[0:1];
  reg [IdxW-1:0] index_span_delay_q[0:1];
  // A lag record index is below 2^12.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [IdxW-1:0] lag_index_delay_q[0:1];
  /* verilator lint_on UNUSEDSIGNAL */

  reg have_first_q;
  reg [PassW-1:0] first_pass_q;
  reg [IdxW-1:0] first_index_q;
  reg [PassW-1:0] last_pass_q;
  reg have_record_q;
  reg [PassW-1:0] last_record_pass_q;

  wire [Passes-1:0] hit_s3;
  wire [PassW-1:0] first_hit_s3;
  wire [31:0] rel_high_s1;

  integer pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= 7'd0;
    end else if (pos_flush) begin
      valid_pipe <= 7'd0;
    end else begin
      valid_pipe <= {valid_pipe[5:0], pos_in_valid};
    end
  end

  // P1, P2: rel = time - B in two halves
  assign rel_high_s1 = time_high_s1 - pos_base[MCH_TIME_W-1:32] - {31'd0, low_s1[32]};

  always @(posedge clk) begin
    low_s1 <= {1'b0, pos_in_time[31:0]} - {1'b0, pos_base[31:0]};
    time_high_s1 <= pos_in_time[MCH_TIME_W-1:32];
    neg_s2 <= rel_high_s1[31];
    far_s2 <= (|rel_high_s1) || (|low_s1[31:RelW]);
    rel_s2 <= low_s1[RelW-1:0];
  end

  // P3: offset from every pass base
  always @(posedge clk) begin
    past_s3 <= !neg_s2 && (far_s2 || (rel_s2 >= pos_end_rel));
    outside_s3 <= neg_s2 || far_s2;
    for (pass = 0; pass < Passes; pass = pass + 1) begin
      offset_s3[pass] <= {1'b0, rel_s2} - {2'b00, pos_pass_base[pass*DposW+:DposW]};
    end
  end

  // P4: the pass that holds the beat
  genvar gp;
  generate
    for (gp = 0; gp < Passes; gp = gp + 1) begin : g_hit
      assign hit_s3[gp] = !outside_s3 && (gp < pos_pairs) && !offset_s3[gp][RelW] &&
                          (offset_s3[gp][RelW-1:0] < {{(RelW - IdxW) {1'b0}}, pos_range});
    end
  endgenerate

  assign first_hit_s3 = first_hit(hit_s3);

  reg [IdxW-1:0] hit_offset;
  always @(*) begin
    case (first_hit_s3)
      3'd1: hit_offset = offset_s3[1][IdxW-1:0];
      3'd2: hit_offset = offset_s3[2][IdxW-1:0];
      3'd3: hit_offset = offset_s3[3][IdxW-1:0];
      3'd4: hit_offset = offset_s3[4][IdxW-1:0];
      default: hit_offset = offset_s3[0][IdxW-1:0];
    endcase
  end

  always @(posedge clk) begin
    past_s4 <= past_s3;
    inrange_s4 <= |hit_s3;
    pass_s4 <= first_hit_s3;
    index_s4 <= hit_offset;
  end

  function [PassW-1:0] first_hit;
    input [Passes-1:0] hits;
    integer scan;
    begin
      first_hit = {PassW{1'b0}};
      for (scan = Passes - 1; scan >= 0; scan = scan - 1) begin
        if (hits[scan]) begin
          first_hit = scan[PassW-1:0];
        end
      end
    end
  endfunction

  // first delivered position and the runs of each RAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_first_q <= 1'b0;
      first_pass_q <= {PassW{1'b0}};
      first_index_q <= {IdxW{1'b0}};
      last_pass_q <= {PassW{1'b0}};
      have_record_q <= 1'b0;
      last_record_pass_q <= {PassW{1'b0}};
    end else if (pos_flush) begin
      have_first_q  <= 1'b0;
      have_record_q <= 1'b0;
    end else if (valid_pipe[3] && inrange_s4) begin
      if (!have_first_q) begin
        have_first_q  <= 1'b1;
        first_pass_q  <= pass_s4;
        first_index_q <= index_s4;
      end
      last_pass_q <= pass_s4;
      if (in_record(index_s4)) begin
        have_record_q <= 1'b1;
        last_record_pass_q <= pass_s4;
      end
    end
  end

  // The lag record runs from g positions before the opening to the end of the window proper.
  function in_record;
    input [IdxW-1:0] index;
    begin
      in_record = (index >= pos_lag_low) && (index < pos_win_end);
    end
  endfunction

  // P5: masks and run starts
  always @(posedge clk) begin
    past_s5 <= past_s4;
    inrange_s5 <= inrange_s4;
    record_s5 <= inrange_s4 && in_record(index_s4);
    last_s5 <= pass_s4 == pos_pairs - 1'b1;
    pass_zero_s5 <= pass_s4 == {PassW{1'b0}};
    end_s5 <= (pass_s4 == pos_pairs - 1'b1) && (index_s4 == pos_range - 1'b1);
    old_ok_s5 <= have_first_q && (pass_s4 > first_pass_q) &&
                 ((index_s4 >= first_index_q) || (pass_s4 >= first_pass_q + 3'd2));
    curve_start_s5 <= !have_first_q || (pass_s4 != last_pass_q);
    lag_start_s5 <= !have_record_q || (pass_s4 != last_record_pass_q);
    lag_last_s5 <= index_s4 == pos_win_last;
    index_s5 <= index_s4;
    index_span_s5 <= index_s4 + {2'b00, pos_span};
    lag_index_s5 <= index_s4 - pos_lag_low;
  end

  // P6, P7: in step with S
  always @(posedge clk) begin
    past_delay_q <= {past_delay_q[0], past_s5};
    inrange_delay_q <= {inrange_delay_q[0], inrange_s5};
    record_delay_q <= {record_delay_q[0], record_s5};
    last_delay_q <= {last_delay_q[0], last_s5};
    pass_zero_delay_q <= {pass_zero_delay_q[0], pass_zero_s5};
    end_delay_q <= {end_delay_q[0], end_s5};
    old_ok_delay_q <= {old_ok_delay_q[0], old_ok_s5};
    curve_start_delay_q <= {curve_start_delay_q[0], curve_start_s5};
    lag_start_delay_q <= {lag_start_delay_q[0], lag_start_s5};
    lag_last_delay_q <= {lag_last_delay_q[0], lag_last_s5};
    index_delay_q[0] <= index_s5;
    index_delay_q[1] <= index_delay_q[0];
    index_span_delay_q[0] <= index_span_s5;
    index_span_delay_q[1] <= index_span_delay_q[0];
    lag_index_delay_q[0] <= lag_index_s5;
    lag_index_delay_q[1] <= lag_index_delay_q[0];
  end

  assign pos_out_valid = valid_pipe[6];
  assign pos_out_past = past_delay_q[1];
  assign pos_out_inrange = inrange_delay_q[1];
  assign pos_out_record = record_delay_q[1];
  assign pos_out_last = last_delay_q[1];
  assign pos_out_pass_zero = pass_zero_delay_q[1];
  assign pos_out_end = end_delay_q[1];
  assign pos_out_old_ok = old_ok_delay_q[1];
  assign pos_out_curve_start = curve_start_delay_q[1];
  assign pos_out_lag_start = lag_start_delay_q[1];
  assign pos_out_lag_last = lag_last_delay_q[1];
  assign pos_out_index = index_delay_q[1];
  assign pos_out_index_span = index_span_delay_q[1];
  assign pos_out_lag_index = lag_index_delay_q[1][MCH_ACQ_LAG_AW:0];
  assign pos_first_pass = first_pass_q;
  assign pos_first_index = first_index_q;

endmodule
