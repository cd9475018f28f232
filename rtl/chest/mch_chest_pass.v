// Channel pass sweep: two streams walk two quarters of the band at a time, one
// bin each per cycle, reading the stored full-band preamble with the 4g offset.
// Table and grid reads for a group of four steps are fetched one group ahead, so
// every read port sees at most one access a cycle. A slope sweep only sums the
// adjacent-bin slope. A smoothing sweep collects four smoothed bins into a
// channel-store word per stream, raises the first two symbols' pilot snapshots
// and sums the residual power of the interior bins.
module mch_chest_pass (
    clk,
    rst_n,
    pass_start,
    pass_smooth,
    pass_nlog2,
    pass_used,
    pass_mask,
    pass_g,
    pass_short_ok,
    pass_df,
    pass_off0,
    pass_off1,
    pass_lat_mod,
    pass_lat_div,
    pass_c0,
    pass_c1,
    pass_c2,
    pass_c3,
    pass_a1,
    pass_a2,
    pass_a3,
    pass_b1,
    pass_b2,
    pass_b3,
    pass_kr,
    pass_ki,
    pass_y_rd_en,
    pass_y_rd_addr,
    pass_y_rd_data,
    pass_grid_rd_en,
    pass_grid_rd_addr,
    pass_grid_rd_data,
    pass_x1_addr,
    pass_x1_data,
    pass_x2_addr,
    pass_x2_data,
    pass_h_wr_en,
    pass_h_wr_addr,
    pass_h_wr_data,
    pass_snap_block,
    pass_snap_valid,
    pass_snap_odd,
    pass_snap_idx,
    pass_snap_data,
    pass_snap_idle,
    pass_busy,
    pass_done,
    pass_nv_acc,
    pass_slope_re,
    pass_slope_im,
    pass_inner_count
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  input wire clk;
  input wire rst_n;
  input wire pass_start;
  input wire pass_smooth;
  input wire [MCH_NLOG2_W-1:0] pass_nlog2;
  input wire [MCH_USED_W-1:0] pass_used;
  input wire [MCH_CHAINS-1:0] pass_mask;
  input wire [MCH_G_W-1:0] pass_g;
  input wire pass_short_ok;
  input wire [MCH_CHEST_DF_W-1:0] pass_df;
  input wire [MCH_PAT_W-1:0] pass_off0;
  input wire [MCH_PAT_W-1:0] pass_off1;
  input wire [3*MCH_CHEST_DF_W-1:0] pass_lat_mod;
  input wire [3*MCH_CHEST_IDX_W-1:0] pass_lat_div;
  input signed [MCH_CHEST_W0_W-1:0] pass_c0;
  input signed [MCH_CHEST_TAP_W-1:0] pass_c1;
  input signed [MCH_CHEST_TAP_W-1:0] pass_c2;
  input signed [MCH_CHEST_TAP_W-1:0] pass_c3;
  input signed [MCH_CHEST_RTAP_W-1:0] pass_a1;
  input signed [MCH_CHEST_RTAP_W-1:0] pass_a2;
  input signed [MCH_CHEST_RTAP_W-1:0] pass_a3;
  input signed [MCH_CHEST_RTAP_W-1:0] pass_b1;
  input signed [MCH_CHEST_RTAP_W-1:0] pass_b2;
  input signed [MCH_CHEST_RTAP_W-1:0] pass_b3;
  input signed [MCH_CHEST_K_W-1:0] pass_kr;
  input signed [MCH_CHEST_K_W-1:0] pass_ki;
  output wire pass_y_rd_en;
  output wire [MCH_CHEST_STORE_AW-1:0] pass_y_rd_addr;
  input wire [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] pass_y_rd_data;
  output wire pass_grid_rd_en;
  output wire [MCH_GRID_W-1:0] pass_grid_rd_addr;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] pass_grid_rd_data;
  output wire [MCH_TBL_X1_AW-1:0] pass_x1_addr;
  input wire [MCH_QPSK_W-1:0] pass_x1_data;
  output wire [MCH_TBL_X2_AW-1:0] pass_x2_addr;
  input wire [MCH_TBL_X2_DW-1:0] pass_x2_data;
  output reg pass_h_wr_en;
  output reg [MCH_CHEST_STORE_AW-1:0] pass_h_wr_addr;
  output reg [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] pass_h_wr_data;
  input wire pass_snap_block;
  output reg pass_snap_valid;
  output reg pass_snap_odd;
  output reg [MCH_LATTICE_W-1:0] pass_snap_idx;
  output reg [MCH_CHAINS*MCH_CPLX_W-1:0] pass_snap_data;
  output wire pass_snap_idle;
  output wire pass_busy;
  output reg pass_done;
  output wire [MCH_CHAINS*MCH_CHEST_NVACC_W-1:0] pass_nv_acc;
  output reg signed [MCH_CHEST_T_W-1:0] pass_slope_re;
  output reg signed [MCH_CHEST_T_W-1:0] pass_slope_im;
  output reg [MCH_CHEST_COUNT_W-1:0] pass_inner_count;

  localparam integer STREAMS = 2;
  localparam integer LAT_IN = MCH_RAM_LAT;
  localparam integer CTRL_D = LAT_IN + MCH_CHEST_LANE_HS_LAT;
  localparam integer DRAIN = MCH_CHEST_LANE_POW_LAT + LAT_IN + 4;
  localparam [MCH_BIN_W-1:0] QUARTER_MAX = 12'd1024;
  localparam [1:0] PH_IDLE = 2'd0;
  localparam [1:0] PH_PRO = 2'd1;
  localparam [1:0] PH_SWEEP = 2'd2;
  localparam [1:0] PH_DRAIN = 2'd3;

  integer c;
  integer d;

  // sweep sequencing
  reg [1:0] phase_q;
  reg sweep_q;
  reg [MCH_BIN_W-1:0] slot_q;
  reg [5:0] drain_q;
  reg y_rd_en_q;
  reg [MCH_CHEST_STORE_AW-1:0] y_rd_addr_q;

  wire [3:0] quarter_shift = MCH_CHEST_NLOG2_TOP - pass_nlog2;
  wire [3:0] lane_shift = pass_nlog2 - MCH_CHEST_QUARTER_LOG2;
  wire [MCH_BIN_W-1:0] quarter_w = QUARTER_MAX >> quarter_shift;
  wire [MCH_BIN_W-1:0] half_n = {quarter_w[MCH_BIN_W-2:0], 1'b0};
  wire [MCH_BIN_W-1:0] segment_last = quarter_w + 12'd3;
  wire [MCH_BIN_W-1:0] nmask = {quarter_w[MCH_BIN_W-3:0], 2'b00} - 12'd1;
  wire [MCH_CHEST_STORE_AW-1:0] qmask = quarter_w[MCH_CHEST_STORE_AW-1:0] - 10'd1;
  wire [MCH_BIN_W-1:0] four_g = {{(MCH_BIN_W - MCH_G_W - 2) {pass_g[MCH_G_W-1]}}, pass_g, 2'b00};
  wire [MCH_BIN_W-1:0] half_used = pass_used >> 1;

  wire slot_real = (phase_q == PH_SWEEP) & (slot_q < quarter_w);
  wire [1:0] slot_phase = slot_q[1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      sweep_q <= 1'b0;
      slot_q <= {MCH_BIN_W{1'b0}};
      drain_q <= 6'd0;
      pass_done <= 1'b0;
      y_rd_en_q <= 1'b0;
      y_rd_addr_q <= {MCH_CHEST_STORE_AW{1'b0}};
    end else begin
      pass_done <= 1'b0;
      y_rd_en_q <= 1'b0;
      case (phase_q)
        PH_IDLE: begin
          if (pass_start) begin
            phase_q <= PH_PRO;
            slot_q  <= {MCH_BIN_W{1'b0}};
            sweep_q <= 1'b0;
          end
        end
        PH_PRO: begin
          slot_q <= slot_q + 1'b1;
          if (slot_q == 12'd3) begin
            phase_q <= PH_SWEEP;
            slot_q <= {MCH_BIN_W{1'b0}};
            y_rd_en_q <= 1'b1;
            y_rd_addr_q <= four_g[MCH_CHEST_STORE_AW-1:0] & qmask;
          end
        end
        PH_SWEEP: begin
          slot_q <= slot_q + 1'b1;
          y_rd_en_q <= (slot_q + 12'd1 < quarter_w);
          y_rd_addr_q <= (y_rd_addr_q + 1'b1) & qmask;
          if (slot_q == segment_last) begin
            slot_q <= {MCH_BIN_W{1'b0}};
            sweep_q <= 1'b1;
            y_rd_en_q <= ~sweep_q;
            y_rd_addr_q <= four_g[MCH_CHEST_STORE_AW-1:0] & qmask;
            if (sweep_q) begin
              phase_q <= PH_DRAIN;
              drain_q <= 6'd0;
            end
          end
        end
        default: begin
          drain_q <= drain_q + 6'd1;
          if (drain_q == DRAIN[5:0]) begin
            phase_q   <= PH_IDLE;
            pass_done <= 1'b1;
          end
        end
      endcase
    end
  end

  assign pass_busy = (phase_q != PH_IDLE);

  // look-ahead group for the table reads
  wire [MCH_BIN_W-1:0] group_base = {slot_q[MCH_BIN_W-1:2], 2'b00} + 12'd4;
  wire group_wrap = (group_base > segment_last);
  reg ahead_valid;
  reg ahead_sweep;
  reg [MCH_BIN_W-1:0] ahead_step;

  always @(*) begin
    ahead_valid = 1'b0;
    ahead_sweep = 1'b0;
    ahead_step  = {MCH_BIN_W{1'b0}};
    if (phase_q == PH_PRO) begin
      ahead_valid = 1'b1;
    end else if (phase_q == PH_SWEEP) begin
      if (!group_wrap) begin
        ahead_valid = (group_base < quarter_w);
        ahead_sweep = sweep_q;
        ahead_step  = group_base;
      end else begin
        ahead_valid = ~sweep_q;
        ahead_sweep = 1'b1;
        ahead_step  = group_base - segment_last - 12'd1;
      end
    end
  end

  wire ahead_stream = slot_phase[0];
  wire ahead_read = ahead_valid & ~slot_phase[1];
  wire [1:0] ahead_quarter = {ahead_stream, ahead_sweep};
  wire [MCH_BIN_W-1:0] ahead_bin = ahead_step | ({10'd0, ahead_quarter} << lane_shift);
  // The grid index drops the two bin bits below it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_BIN_W-1:0] ahead_rx = (ahead_bin + four_g) & nmask;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pass_grid_rd_en = ahead_read;
  assign pass_grid_rd_addr = ahead_rx[MCH_BIN_W-1:2];
  assign pass_x1_addr = ahead_bin[MCH_BIN_W-1:2];
  assign pass_x2_addr = ahead_bin[MCH_BIN_W-1:4];

  reg [1:0] ahead_read_q;
  reg [1:0] ahead_stream_q;
  reg [1:0] ahead_sub_q[0:1];
  reg [MCH_CHAINS*MCH_CPLX_W-1:0] stage_grid_q[0:STREAMS-1];
  reg [MCH_QPSK_W-1:0] stage_x1_q[0:STREAMS-1];
  reg [7:0] stage_x2_q[0:STREAMS-1];
  reg [MCH_CHAINS*MCH_CPLX_W-1:0] cur_grid_q[0:STREAMS-1];
  reg [MCH_QPSK_W-1:0] cur_x1_q[0:STREAMS-1];
  reg [7:0] cur_x2_q[0:STREAMS-1];
  wire [7:0] x2_group = pass_x2_data[ahead_sub_q[1]*8+:8];

  always @(posedge clk) begin
    ahead_read_q   <= {ahead_read_q[0], ahead_read};
    ahead_stream_q <= {ahead_stream_q[0], ahead_stream};
    ahead_sub_q[0] <= ahead_bin[3:2];
    ahead_sub_q[1] <= ahead_sub_q[0];
    if (ahead_read_q[1]) begin
      stage_grid_q[ahead_stream_q[1]] <= pass_grid_rd_data;
      stage_x1_q[ahead_stream_q[1]]   <= pass_x1_data;
      stage_x2_q[ahead_stream_q[1]]   <= x2_group;
    end
    if (slot_phase == 2'd1) begin
      for (c = 0; c < STREAMS; c = c + 1) begin
        cur_grid_q[c] <= stage_grid_q[c];
        cur_x1_q[c]   <= stage_x1_q[c];
        cur_x2_q[c]   <= stage_x2_q[c];
      end
    end
  end

  // step issue: preamble store read and per-stream bins
  wire [MCH_BIN_W-1:0] bin_s[0:STREAMS-1];
  wire [MCH_BIN_W-1:0] rx_s[0:STREAMS-1];
  wire used_s[0:STREAMS-1];
  wire [1:0] lane_sel_s[0:STREAMS-1];

  genvar s;
  generate
    for (s = 0; s < STREAMS; s = s + 1) begin : g_bin
      wire [1:0] q_id = {(s == 1), sweep_q};
      wire upper = (bin_s[s] >= half_n);
      wire [MCH_BIN_W-1:0] bin_dist = upper ? (nmask - bin_s[s] + 12'd1) : bin_s[s];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MCH_BIN_W-1:0] rx_quarter = rx_s[s] >> lane_shift;
      /* verilator lint_on UNUSEDSIGNAL */
      assign bin_s[s] = slot_q | ({10'd0, q_id} << lane_shift);
      assign rx_s[s] = (bin_s[s] + four_g) & nmask;
      assign lane_sel_s[s] = rx_quarter[1:0];
      assign used_s[s] = slot_real & (bin_dist != 12'd0) & (bin_dist <= half_used);
    end
  endgenerate

  // The preamble store request comes from registers that follow the slot a cycle
  // ahead, because its address and enable fan out to every chain's macros.
  assign pass_y_rd_en   = y_rd_en_q;
  assign pass_y_rd_addr = y_rd_addr_q;

  // lattice counters per stream
  reg [MCH_CHEST_DF_W-1:0] lat_mod_q[0:STREAMS-1];
  reg [MCH_CHEST_IDX_W-1:0] lat_div_q[0:STREAMS-1];
  reg prev_used_q[0:STREAMS-1];

  wire [MCH_CHEST_DF_W-1:0] lat_mod_start[0:STREAMS-1];
  wire [MCH_CHEST_IDX_W-1:0] lat_div_start[0:STREAMS-1];

  assign lat_mod_start[0] = sweep_q ? pass_lat_mod[0+:MCH_CHEST_DF_W] : {MCH_CHEST_DF_W{1'b0}};
  assign lat_div_start[0] = sweep_q ? pass_lat_div[0+:MCH_CHEST_IDX_W] : {MCH_CHEST_IDX_W{1'b0}};
  assign lat_mod_start[1] = sweep_q ? pass_lat_mod[2*MCH_CHEST_DF_W+:MCH_CHEST_DF_W] : pass_lat_mod[MCH_CHEST_DF_W+:MCH_CHEST_DF_W];
  assign lat_div_start[1] = sweep_q ? pass_lat_div[2*MCH_CHEST_IDX_W+:MCH_CHEST_IDX_W] : pass_lat_div[MCH_CHEST_IDX_W+:MCH_CHEST_IDX_W];

  wire [ MCH_CHEST_DF_W-1:0] lat_mod_now[0:STREAMS-1];
  wire [MCH_CHEST_IDX_W-1:0] lat_div_now[0:STREAMS-1];

  generate
    for (s = 0; s < STREAMS; s = s + 1) begin : g_lat
      assign lat_mod_now[s] = (slot_q == 12'd0) ? lat_mod_start[s] : lat_mod_q[s];
      assign lat_div_now[s] = (slot_q == 12'd0) ? lat_div_start[s] : lat_div_q[s];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lat_mod_q[s]   <= {MCH_CHEST_DF_W{1'b0}};
          lat_div_q[s]   <= {MCH_CHEST_IDX_W{1'b0}};
          prev_used_q[s] <= 1'b0;
        end else if (slot_real) begin
          prev_used_q[s] <= used_s[s];
          if (lat_mod_now[s] + 1'b1 == pass_df) begin
            lat_mod_q[s] <= {MCH_CHEST_DF_W{1'b0}};
            lat_div_q[s] <= lat_div_now[s] + 1'b1;
          end else begin
            lat_mod_q[s] <= lat_mod_now[s] + 1'b1;
            lat_div_q[s] <= lat_div_now[s];
          end
        end
      end
    end
  endgenerate

  // control word per stream, delayed to the lane outputs
  localparam integer CW_USED = 0;
  localparam integer CW_LAST = 1;
  localparam integer CW_SNAP0 = 2;
  localparam integer CW_SNAP1 = 3;
  localparam integer CW_PAIR = 4;
  localparam integer CW_COMB = 5;
  localparam integer CW_REAL = 6;
  localparam integer CW_IDX = 7;
  localparam integer CW_BIN = CW_IDX + MCH_LATTICE_W;
  localparam integer CW_LANE = CW_BIN + MCH_BIN_W;
  localparam integer CW_W = CW_LANE + 2;

  wire [CW_W-1:0] ctrl_issue[0:STREAMS-1];
  reg [CW_W-1:0] ctrl_q[0:STREAMS-1][0:CTRL_D-1];

  generate
    for (s = 0; s < STREAMS; s = s + 1) begin : g_ctrl
      wire grid_step = (slot_q[1:0] == 2'd0);
      wire [MCH_CHEST_DF_W-1:0] off0 = {1'b0, pass_off0};
      wire [MCH_CHEST_DF_W-1:0] off1 = {1'b0, pass_off1};
      assign ctrl_issue[s][CW_USED] = used_s[s];
      assign ctrl_issue[s][CW_LAST] = pass_smooth & slot_real & (slot_q[1:0] == 2'd3);
      assign ctrl_issue[s][CW_SNAP0] = pass_smooth & used_s[s] & (lat_mod_now[s] == off0);
      assign ctrl_issue[s][CW_SNAP1] = pass_smooth & used_s[s] & (lat_mod_now[s] == off1);
      assign ctrl_issue[s][CW_PAIR] = ~pass_smooth & used_s[s] & prev_used_q[s] & (slot_q != 12'd0);
      assign ctrl_issue[s][CW_COMB] = used_s[s] & grid_step & pass_short_ok;
      assign ctrl_issue[s][CW_REAL] = slot_real;
      assign ctrl_issue[s][CW_IDX+:MCH_LATTICE_W] = lat_div_now[s][MCH_LATTICE_W-1:0];
      assign ctrl_issue[s][CW_BIN+:MCH_BIN_W] = bin_s[s];
      assign ctrl_issue[s][CW_LANE+:2] = lane_sel_s[s];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (d = 0; d < CTRL_D; d = d + 1) begin
            ctrl_q[s][d] <= {CW_W{1'b0}};
          end
        end else begin
          ctrl_q[s][0] <= ctrl_issue[s];
          for (d = 1; d < CTRL_D; d = d + 1) begin
            ctrl_q[s][d] <= ctrl_q[s][d-1];
          end
        end
      end
    end
  endgenerate

  // lanes: stream s, chain c
  wire [MCH_CPLX_W-1:0] lane_hs[0:STREAMS-1][0:MCH_CHAINS-1];
  wire [MCH_CHEST_POW_W-1:0] lane_pow[0:STREAMS-1][0:MCH_CHAINS-1];
  wire lane_inner[0:STREAMS-1][0:MCH_CHAINS-1];
  wire signed [MCH_CHEST_SLOPE_W-1:0] lane_sl_re[0:STREAMS-1][0:MCH_CHAINS-1];
  wire signed [MCH_CHEST_SLOPE_W-1:0] lane_sl_im[0:STREAMS-1][0:MCH_CHAINS-1];

  genvar ch;
  generate
    for (s = 0; s < STREAMS; s = s + 1) begin : g_stream
      wire [CW_W-1:0] cw_in = ctrl_q[s][LAT_IN-1];
      wire [1:0] in_lane = cw_in[CW_LANE+:2];
      wire [1:0] in_sub = cw_in[CW_BIN+:2];
      for (ch = 0; ch < MCH_CHAINS; ch = ch + 1) begin : g_chain
        wire [MCH_CHEST_WORD_W-1:0] y_word = pass_y_rd_data[ch*MCH_CHEST_WORD_W+:MCH_CHEST_WORD_W];
        wire [MCH_CPLX_W-1:0] y2_bin = y_word[in_lane*MCH_CPLX_W+:MCH_CPLX_W];
        wire [MCH_QPSK_W-1:0] code2 = cur_x2_q[s][in_sub*MCH_QPSK_W+:MCH_QPSK_W];

        mch_chest_lane u_lane (
            .clk(clk),
            .lane_y2(y2_bin),
            .lane_code2(code2),
            .lane_y1(cur_grid_q[s][ch*MCH_CPLX_W+:MCH_CPLX_W]),
            .lane_code1(cur_x1_q[s]),
            .lane_comb(cw_in[CW_COMB]),
            .lane_used(cw_in[CW_USED]),
            .lane_c0(pass_c0),
            .lane_c1(pass_c1),
            .lane_c2(pass_c2),
            .lane_c3(pass_c3),
            .lane_a1(pass_a1),
            .lane_a2(pass_a2),
            .lane_a3(pass_a3),
            .lane_b1(pass_b1),
            .lane_b2(pass_b2),
            .lane_b3(pass_b3),
            .lane_kr(pass_kr),
            .lane_ki(pass_ki),
            .lane_hs(lane_hs[s][ch]),
            .lane_pow(lane_pow[s][ch]),
            .lane_inner(lane_inner[s][ch]),
            .lane_slope_re(lane_sl_re[s][ch]),
            .lane_slope_im(lane_sl_im[s][ch])
        );
      end
    end
  endgenerate

  // channel-store words
  reg [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] word_q[0:STREAMS-1];
  reg [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] pend_data_q[0:STREAMS-1];
  reg [MCH_CHEST_STORE_AW-1:0] pend_addr_q[0:STREAMS-1];
  reg pend_vld_q[0:STREAMS-1];
  reg [MCH_CHAINS*MCH_CPLX_W-1:0] hs_masked[0:STREAMS-1];
  reg [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] word_d[0:STREAMS-1];

  always @(*) begin
    for (d = 0; d < STREAMS; d = d + 1) begin
      word_d[d] = word_q[d];
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        hs_masked[d][c*MCH_CPLX_W+:MCH_CPLX_W] = pass_mask[c] ? lane_hs[d][c] : {MCH_CPLX_W{1'b0}};
        word_d[d][c*MCH_CHEST_WORD_W+ctrl_q[d][CTRL_D-1][CW_BIN+:2]*MCH_CPLX_W+:MCH_CPLX_W] =
            hs_masked[d][c*MCH_CPLX_W+:MCH_CPLX_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (d = 0; d < STREAMS; d = d + 1) begin
        pend_vld_q[d]  <= 1'b0;
        pend_addr_q[d] <= {MCH_CHEST_STORE_AW{1'b0}};
      end
      pass_h_wr_en   <= 1'b0;
      pass_h_wr_addr <= {MCH_CHEST_STORE_AW{1'b0}};
    end else begin
      pass_h_wr_en <= 1'b0;
      if (pend_vld_q[0]) begin
        pass_h_wr_en   <= 1'b1;
        pass_h_wr_addr <= pend_addr_q[0];
        pend_vld_q[0]  <= 1'b0;
      end else if (pend_vld_q[1]) begin
        pass_h_wr_en   <= 1'b1;
        pass_h_wr_addr <= pend_addr_q[1];
        pend_vld_q[1]  <= 1'b0;
      end
      for (d = 0; d < STREAMS; d = d + 1) begin
        if (ctrl_q[d][CTRL_D-1][CW_LAST]) begin
          pend_vld_q[d]  <= 1'b1;
          pend_addr_q[d] <= ctrl_q[d][CTRL_D-1][CW_BIN+2+:MCH_CHEST_STORE_AW];
        end
      end
    end
  end

  always @(posedge clk) begin
    pass_h_wr_data <= pend_vld_q[0] ? pend_data_q[0] : pend_data_q[1];
    for (d = 0; d < STREAMS; d = d + 1) begin
      if (ctrl_q[d][CTRL_D-1][CW_REAL]) begin
        word_q[d] <= word_d[d];
      end
      if (ctrl_q[d][CTRL_D-1][CW_LAST]) begin
        pend_data_q[d] <= word_d[d];
      end
    end
  end

  // pilot snapshots of data symbols 0 and 1
  reg [3:0] snap_vld_q;
  reg [MCH_LATTICE_W-1:0] snap_idx_q[0:3];
  reg [MCH_CHAINS*MCH_CPLX_W-1:0] snap_data_q[0:3];
  reg [1:0] snap_pick;
  reg snap_any;

  always @(*) begin
    snap_any  = |snap_vld_q;
    snap_pick = 2'd0;
    if (snap_vld_q[3]) begin
      snap_pick = 2'd3;
    end
    if (snap_vld_q[2]) begin
      snap_pick = 2'd2;
    end
    if (snap_vld_q[1]) begin
      snap_pick = 2'd1;
    end
    if (snap_vld_q[0]) begin
      snap_pick = 2'd0;
    end
  end

  assign pass_snap_idle = ~snap_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_vld_q <= 4'd0;
      pass_snap_valid <= 1'b0;
      pass_snap_odd <= 1'b0;
      pass_snap_idx <= {MCH_LATTICE_W{1'b0}};
    end else begin
      pass_snap_valid <= snap_any & ~pass_snap_block;
      if (snap_any & ~pass_snap_block) begin
        pass_snap_odd <= snap_pick[0];
        pass_snap_idx <= snap_idx_q[snap_pick];
        snap_vld_q[snap_pick] <= 1'b0;
      end
      for (d = 0; d < STREAMS; d = d + 1) begin
        if (ctrl_q[d][CTRL_D-1][CW_SNAP0]) begin
          snap_vld_q[2*d] <= 1'b1;
        end
        if (ctrl_q[d][CTRL_D-1][CW_SNAP1]) begin
          snap_vld_q[2*d+1] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (snap_any & ~pass_snap_block) begin
      pass_snap_data <= snap_data_q[snap_pick];
    end
    for (d = 0; d < STREAMS; d = d + 1) begin
      if (ctrl_q[d][CTRL_D-1][CW_SNAP0]) begin
        snap_idx_q[2*d]  <= ctrl_q[d][CTRL_D-1][CW_IDX+:MCH_LATTICE_W];
        snap_data_q[2*d] <= hs_masked[d];
      end
      if (ctrl_q[d][CTRL_D-1][CW_SNAP1]) begin
        snap_idx_q[2*d+1]  <= ctrl_q[d][CTRL_D-1][CW_IDX+:MCH_LATTICE_W];
        snap_data_q[2*d+1] <= hs_masked[d];
      end
    end
  end

  // residual power per chain over the interior bins, and their count
  reg [MCH_CHEST_NVACC_W-1:0] nv_acc_q[0:MCH_CHAINS-1];
  wire [MCH_CHEST_NVACC_W-1:0] pow_ext[0:STREAMS-1][0:MCH_CHAINS-1];
  wire [1:0] inner_now = {lane_inner[1][0], lane_inner[0][0]};

  generate
    for (s = 0; s < STREAMS; s = s + 1) begin : g_pow
      for (ch = 0; ch < MCH_CHAINS; ch = ch + 1) begin : g_pow_chain
        assign pow_ext[s][ch] = lane_inner[s][0] ?
            {{(MCH_CHEST_NVACC_W - MCH_CHEST_POW_W) {1'b0}}, lane_pow[s][ch]} : {MCH_CHEST_NVACC_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_inner_count <= {MCH_CHEST_COUNT_W{1'b0}};
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        nv_acc_q[c] <= {MCH_CHEST_NVACC_W{1'b0}};
      end
    end else if (pass_start & pass_smooth) begin
      pass_inner_count <= {MCH_CHEST_COUNT_W{1'b0}};
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        nv_acc_q[c] <= {MCH_CHEST_NVACC_W{1'b0}};
      end
    end else if (pass_smooth) begin
      pass_inner_count <= pass_inner_count + {{(MCH_CHEST_COUNT_W - 1) {1'b0}}, inner_now[0]} +
          {{(MCH_CHEST_COUNT_W - 1) {1'b0}}, inner_now[1]};
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        if (pass_mask[c]) begin
          nv_acc_q[c] <= nv_acc_q[c] + pow_ext[0][c] + pow_ext[1][c];
        end
      end
    end
  end

  generate
    for (ch = 0; ch < MCH_CHAINS; ch = ch + 1) begin : g_nv
      assign pass_nv_acc[ch*MCH_CHEST_NVACC_W+:MCH_CHEST_NVACC_W] = nv_acc_q[ch];
    end
  endgenerate

  // slope sum
  localparam integer SLOPE_TAP = LAT_IN + MCH_CHEST_LANE_SLOPE_LAT;
  localparam integer SUM4_W = MCH_CHEST_SLOPE_W + 2;
  reg signed [SUM4_W-1:0] sl_part_re_q[0:STREAMS-1];
  reg signed [SUM4_W-1:0] sl_part_im_q[0:STREAMS-1];

  reg signed [SUM4_W-1:0] part_re[0:STREAMS-1];
  reg signed [SUM4_W-1:0] part_im[0:STREAMS-1];

  always @(*) begin
    for (d = 0; d < STREAMS; d = d + 1) begin
      part_re[d] = {SUM4_W{1'b0}};
      part_im[d] = {SUM4_W{1'b0}};
      if (ctrl_q[d][SLOPE_TAP-1][CW_PAIR]) begin
        for (c = 0; c < MCH_CHAINS; c = c + 1) begin
          if (pass_mask[c]) begin
            part_re[d] = part_re[d] + {{2{lane_sl_re[d][c][MCH_CHEST_SLOPE_W-1]}}, lane_sl_re[d][c]};
            part_im[d] = part_im[d] + {{2{lane_sl_im[d][c][MCH_CHEST_SLOPE_W-1]}}, lane_sl_im[d][c]};
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_slope_re <= {MCH_CHEST_T_W{1'b0}};
      pass_slope_im <= {MCH_CHEST_T_W{1'b0}};
      for (d = 0; d < STREAMS; d = d + 1) begin
        sl_part_re_q[d] <= {SUM4_W{1'b0}};
        sl_part_im_q[d] <= {SUM4_W{1'b0}};
      end
    end else begin
      for (d = 0; d < STREAMS; d = d + 1) begin
        sl_part_re_q[d] <= part_re[d];
        sl_part_im_q[d] <= part_im[d];
      end
      if (pass_start & ~pass_smooth) begin
        pass_slope_re <= {MCH_CHEST_T_W{1'b0}};
        pass_slope_im <= {MCH_CHEST_T_W{1'b0}};
      end else if (~pass_smooth) begin
        pass_slope_re <= pass_slope_re + {{(MCH_CHEST_T_W - SUM4_W) {sl_part_re_q[0][SUM4_W-1]}}, sl_part_re_q[0]} +
            {{(MCH_CHEST_T_W - SUM4_W) {sl_part_re_q[1][SUM4_W-1]}}, sl_part_re_q[1]};
        pass_slope_im <= pass_slope_im + {{(MCH_CHEST_T_W - SUM4_W) {sl_part_im_q[0][SUM4_W-1]}}, sl_part_im_q[0]} +
            {{(MCH_CHEST_T_W - SUM4_W) {sl_part_im_q[1][SUM4_W-1]}}, sl_part_im_q[1]};
      end
    end
  end

endmodule
