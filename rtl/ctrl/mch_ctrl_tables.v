// Both table sets of the burst controller, their datapath read ports and the register read-back.
// Every table of every set is its own array, so software can load or read back the free set while
// the datapath reads the set in use. A register access takes the array's port for one cycle in
// place of the datapath; the register file refuses it for a set in use, whose port it never takes.
module mch_ctrl_tables (
    clk,
    rst_n,
    tbl_wr_valid,
    tbl_wr_set,
    tbl_wr_sel,
    tbl_wr_index,
    tbl_wr_data,
    tbl_rd_valid,
    tbl_rd_set,
    tbl_rd_sel,
    tbl_rd_index,
    tbl_rd_data,
    tbl_v_set,
    tbl_v_addr,
    tbl_v_data,
    tbl_x1_set,
    tbl_x1_addr,
    tbl_x1_data,
    tbl_x2_set,
    tbl_x2_addr,
    tbl_x2_data,
    tbl_pn0_set,
    tbl_pn0_addr,
    tbl_pn0_data,
    tbl_pn1_set,
    tbl_pn1_addr,
    tbl_pn1_data,
    tbl_pat_set,
    tbl_pat_addr,
    tbl_pat_data,
    tbl_pat1_set,
    tbl_pat1_addr,
    tbl_pat1_data
);

  `include "mch_all.vh"
  `include "mch_ctrl.vh"

  input wire clk;
  input wire rst_n;
  input wire tbl_wr_valid;
  input wire tbl_wr_set;
  input wire [MCH_TBL_SEL_W-1:0] tbl_wr_sel;
  input wire [MCH_TBL_IDX_W-1:0] tbl_wr_index;
  input wire [31:0] tbl_wr_data;
  input wire tbl_rd_valid;
  input wire tbl_rd_set;
  input wire [MCH_TBL_SEL_W-1:0] tbl_rd_sel;
  input wire [MCH_TBL_IDX_W-1:0] tbl_rd_index;
  output wire [31:0] tbl_rd_data;
  input wire tbl_v_set;
  input wire [MCH_TBL_V_AW-1:0] tbl_v_addr;
  output wire [MCH_V_W-1:0] tbl_v_data;
  input wire tbl_x1_set;
  input wire [MCH_TBL_X1_AW-1:0] tbl_x1_addr;
  output wire [MCH_QPSK_W-1:0] tbl_x1_data;
  input wire tbl_x2_set;
  input wire [MCH_TBL_X2_AW-1:0] tbl_x2_addr;
  output wire [MCH_TBL_X2_DW-1:0] tbl_x2_data;
  input wire tbl_pn0_set;
  input wire [MCH_TBL_PN_AW-1:0] tbl_pn0_addr;
  output wire [MCH_TBL_PN_DW-1:0] tbl_pn0_data;
  input wire tbl_pn1_set;
  input wire [MCH_TBL_PN_AW-1:0] tbl_pn1_addr;
  output wire [MCH_TBL_PN_DW-1:0] tbl_pn1_data;
  input wire tbl_pat_set;
  input wire [MCH_TBL_PAT_AW-1:0] tbl_pat_addr;
  output wire [MCH_PAT_W-1:0] tbl_pat_data;
  input wire tbl_pat1_set;
  input wire [MCH_TBL_PAT_AW-1:0] tbl_pat1_addr;
  output wire [MCH_PAT_W-1:0] tbl_pat1_data;

  localparam integer V_LO_W = 32;
  localparam integer V_HI_W = MCH_V_W - V_LO_W;
  localparam integer X1_SEL_W = MCH_TBL_X1_AW - MCH_TBL_X1_WAW;

  // v staging word
  reg [V_LO_W-1:0] v_low_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_low_q <= {V_LO_W{1'b0}};
    end else if (tbl_wr_valid & (tbl_wr_sel == MCH_TBL_SEL_VLO)) begin
      v_low_q <= tbl_wr_data;
    end
  end

  // read selects delayed to the data
  reg [MCH_RAM_LAT-1:0] v_set_q;
  reg [MCH_RAM_LAT-1:0] x1_set_q;
  reg [MCH_RAM_LAT-1:0] x2_set_q;
  reg [MCH_RAM_LAT-1:0] pn0_set_q;
  reg [MCH_RAM_LAT-1:0] pn1_set_q;
  reg [MCH_RAM_LAT-1:0] pat_set_q;
  reg [MCH_RAM_LAT-1:0] pat1_set_q;
  reg [X1_SEL_W-1:0] x1_lane_s1;
  reg [X1_SEL_W-1:0] x1_lane_s2;

  // register read-back, its table and set delayed to the data
  reg [MCH_RAM_LAT-1:0] rd_valid_q;
  reg [MCH_TBL_SEL_W-1:0] rd_sel_q[0:MCH_RAM_LAT-1];
  reg [MCH_RAM_LAT-1:0] rd_set_q;
  integer k;

  wire rd_v = tbl_rd_valid & ((tbl_rd_sel == MCH_TBL_SEL_VLO) | (tbl_rd_sel == MCH_TBL_SEL_VHI));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= {MCH_RAM_LAT{1'b0}};
      rd_set_q   <= {MCH_RAM_LAT{1'b0}};
      for (k = 0; k < MCH_RAM_LAT; k = k + 1) begin
        rd_sel_q[k] <= MCH_TBL_SEL_X1;
      end
    end else begin
      rd_valid_q  <= {rd_valid_q[MCH_RAM_LAT-2:0], tbl_rd_valid};
      rd_set_q    <= {rd_set_q[MCH_RAM_LAT-2:0], tbl_rd_set};
      rd_sel_q[0] <= tbl_rd_sel;
      for (k = 1; k < MCH_RAM_LAT; k = k + 1) begin
        rd_sel_q[k] <= rd_sel_q[k-1];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_set_q <= {MCH_RAM_LAT{1'b0}};
      x1_set_q <= {MCH_RAM_LAT{1'b0}};
      x2_set_q <= {MCH_RAM_LAT{1'b0}};
      pn0_set_q <= {MCH_RAM_LAT{1'b0}};
      pn1_set_q <= {MCH_RAM_LAT{1'b0}};
      pat_set_q <= {MCH_RAM_LAT{1'b0}};
      pat1_set_q <= {MCH_RAM_LAT{1'b0}};
      x1_lane_s1 <= {X1_SEL_W{1'b0}};
      x1_lane_s2 <= {X1_SEL_W{1'b0}};
    end else begin
      v_set_q <= {v_set_q[MCH_RAM_LAT-2:0], tbl_v_set};
      x1_set_q <= {x1_set_q[MCH_RAM_LAT-2:0], tbl_x1_set};
      x2_set_q <= {x2_set_q[MCH_RAM_LAT-2:0], tbl_x2_set};
      pn0_set_q <= {pn0_set_q[MCH_RAM_LAT-2:0], tbl_pn0_set};
      pn1_set_q <= {pn1_set_q[MCH_RAM_LAT-2:0], tbl_pn1_set};
      pat_set_q <= {pat_set_q[MCH_RAM_LAT-2:0], tbl_pat_set};
      pat1_set_q <= {pat1_set_q[MCH_RAM_LAT-2:0], tbl_pat1_set};
      x1_lane_s1 <= tbl_x1_addr[X1_SEL_W-1:0];
      x1_lane_s2 <= x1_lane_s1;
    end
  end

  wire [MCH_V_W-1:0] v_word[0:MCH_TSET_NUM-1];
  wire [31:0] x1_word[0:MCH_TSET_NUM-1];
  wire [MCH_TBL_X2_DW-1:0] x2_word[0:MCH_TSET_NUM-1];
  wire [MCH_TBL_PN_DW-1:0] pn0_word[0:MCH_TSET_NUM-1];
  wire [MCH_TBL_PN_DW-1:0] pn1_word[0:MCH_TSET_NUM-1];
  wire [MCH_PAT_W-1:0] pat_word[0:MCH_TSET_NUM-1];
  wire [MCH_PAT_W-1:0] pat1_word[0:MCH_TSET_NUM-1];

  genvar s;
  generate
    for (s = 0; s < MCH_TSET_NUM; s = s + 1) begin : g_set
      wire set_hit = tbl_wr_valid & (tbl_wr_set == s[0]);
      wire x1_we = set_hit & (tbl_wr_sel == MCH_TBL_SEL_X1);
      wire x2_we = set_hit & (tbl_wr_sel == MCH_TBL_SEL_X2);
      wire pn_we = set_hit & (tbl_wr_sel == MCH_TBL_SEL_PN);
      wire pat_we = set_hit & (tbl_wr_sel == MCH_TBL_SEL_PAT);
      wire v_we = set_hit & (tbl_wr_sel == MCH_TBL_SEL_VHI);
      wire rd_hit = tbl_rd_valid & (tbl_rd_set == s[0]);
      wire x1_re = rd_hit & (tbl_rd_sel == MCH_TBL_SEL_X1);
      wire x2_re = rd_hit & (tbl_rd_sel == MCH_TBL_SEL_X2);
      wire pn_re = rd_hit & (tbl_rd_sel == MCH_TBL_SEL_PN);
      wire pat_re = rd_hit & (tbl_rd_sel == MCH_TBL_SEL_PAT);
      wire v_re = rd_hit & rd_v;

      // short preamble codes, 16 per word
      mch_ram_tp #(
          .DEPTH(MCH_TBL_X1_WORDS),
          .WIDTH(32),
          .AW(MCH_TBL_X1_WAW)
      ) u_x1 (
          .clk(clk),
          .ram_we(x1_we),
          .ram_waddr(tbl_wr_index[MCH_TBL_X1_WAW-1:0]),
          .ram_wdata(tbl_wr_data),
          .ram_re(1'b1),
          .ram_raddr(x1_re ? tbl_rd_index[MCH_TBL_X1_WAW-1:0] : tbl_x1_addr[MCH_TBL_X1_AW-1:X1_SEL_W]),
          .ram_rdata(x1_word[s])
      );

      // Writes and register reads never meet in one cycle (the register file accepts a table
      // read only in a cycle without a write), so one register address serves both.
      wire [MCH_TBL_X2_AW-1:0] x2_reg_addr = x2_we ? tbl_wr_index[MCH_TBL_X2_AW-1:0]
                                                   : tbl_rd_index[MCH_TBL_X2_AW-1:0];
      wire [MCH_TBL_V_AW-1:0] v_reg_addr = v_we ? tbl_wr_index[MCH_TBL_V_AW-1:0]
                                                : tbl_rd_index[MCH_TBL_V_AW-1:0];

      // full-band codes
      mch_ram_sp #(
          .DEPTH(MCH_TBL_X2_WORDS),
          .WIDTH(MCH_TBL_X2_DW),
          .AW(MCH_TBL_X2_AW)
      ) u_x2 (
          .clk(clk),
          .ram_en(1'b1),
          .ram_we(x2_we),
          .ram_addr((x2_we | x2_re) ? x2_reg_addr : tbl_x2_addr),
          .ram_wdata(tbl_wr_data),
          .ram_rdata(x2_word[s])
      );

      // pilot PN, one copy per read port
      mch_ram_tp #(
          .DEPTH(MCH_TBL_PN_WORDS),
          .WIDTH(MCH_TBL_PN_DW),
          .AW(MCH_TBL_PN_AW)
      ) u_pn0 (
          .clk(clk),
          .ram_we(pn_we),
          .ram_waddr(tbl_wr_index[MCH_TBL_PN_AW-1:0]),
          .ram_wdata(tbl_wr_data),
          .ram_re(1'b1),
          .ram_raddr(pn_re ? tbl_rd_index[MCH_TBL_PN_AW-1:0] : tbl_pn0_addr),
          .ram_rdata(pn0_word[s])
      );

      mch_ram_tp #(
          .DEPTH(MCH_TBL_PN_WORDS),
          .WIDTH(MCH_TBL_PN_DW),
          .AW(MCH_TBL_PN_AW)
      ) u_pn1 (
          .clk(clk),
          .ram_we(pn_we),
          .ram_waddr(tbl_wr_index[MCH_TBL_PN_AW-1:0]),
          .ram_wdata(tbl_wr_data),
          .ram_re(1'b1),
          .ram_raddr(tbl_pn1_addr),
          .ram_rdata(pn1_word[s])
      );

      // pilot pattern, one copy per read port
      mch_ram_tp #(
          .DEPTH(MCH_TBL_PAT_WORDS),
          .WIDTH(MCH_PAT_W),
          .AW(MCH_TBL_PAT_AW)
      ) u_pat (
          .clk(clk),
          .ram_we(pat_we),
          .ram_waddr(tbl_wr_index[MCH_TBL_PAT_AW-1:0]),
          .ram_wdata(tbl_wr_data[MCH_PAT_W-1:0]),
          .ram_re(1'b1),
          .ram_raddr(pat_re ? tbl_rd_index[MCH_TBL_PAT_AW-1:0] : tbl_pat_addr),
          .ram_rdata(pat_word[s])
      );

      mch_ram_tp #(
          .DEPTH(MCH_TBL_PAT_WORDS),
          .WIDTH(MCH_PAT_W),
          .AW(MCH_TBL_PAT_AW)
      ) u_pat1 (
          .clk(clk),
          .ram_we(pat_we),
          .ram_waddr(tbl_wr_index[MCH_TBL_PAT_AW-1:0]),
          .ram_wdata(tbl_wr_data[MCH_PAT_W-1:0]),
          .ram_re(1'b1),
          .ram_raddr(tbl_pat1_addr),
          .ram_rdata(pat1_word[s])
      );

      // v words
      mch_ram_sp #(
          .DEPTH(MCH_TBL_V_DEPTH),
          .WIDTH(MCH_V_W),
          .AW(MCH_TBL_V_AW)
      ) u_v (
          .clk(clk),
          .ram_en(1'b1),
          .ram_we(v_we),
          .ram_addr((v_we | v_re) ? v_reg_addr : tbl_v_addr),
          .ram_wdata({tbl_wr_data[V_HI_W-1:0], v_low_q}),
          .ram_rdata(v_word[s])
      );
    end
  endgenerate

  // register read-back data, selected after the output registers
  wire rd_last_set = rd_set_q[MCH_RAM_LAT-1];
  wire [MCH_TBL_SEL_W-1:0] rd_last_sel = rd_sel_q[MCH_RAM_LAT-1];
  wire [MCH_V_W-1:0] rd_v_word = v_word[rd_last_set];
  reg [31:0] rd_word;

  always @(*) begin
    case (rd_last_sel)
      MCH_TBL_SEL_X1: rd_word = x1_word[rd_last_set];
      MCH_TBL_SEL_X2: rd_word = x2_word[rd_last_set];
      MCH_TBL_SEL_PN: rd_word = pn0_word[rd_last_set];
      MCH_TBL_SEL_PAT: rd_word = {{(32 - MCH_PAT_W) {1'b0}}, pat_word[rd_last_set]};
      MCH_TBL_SEL_VLO: rd_word = rd_v_word[V_LO_W-1:0];
      default: rd_word = {{(32 - V_HI_W) {1'b0}}, rd_v_word[MCH_V_W-1:V_LO_W]};
    endcase
  end

  assign tbl_rd_data = rd_valid_q[MCH_RAM_LAT-1] ? rd_word : 32'd0;

  // set and lane selection after the output registers
  wire [31:0] x1_sel_word = x1_set_q[MCH_RAM_LAT-1] ? x1_word[1] : x1_word[0];

  assign tbl_x1_data = x1_sel_word[x1_lane_s2*MCH_QPSK_W+:MCH_QPSK_W];
  assign tbl_x2_data = x2_set_q[MCH_RAM_LAT-1] ? x2_word[1] : x2_word[0];
  assign tbl_pn0_data = pn0_set_q[MCH_RAM_LAT-1] ? pn0_word[1] : pn0_word[0];
  assign tbl_pn1_data = pn1_set_q[MCH_RAM_LAT-1] ? pn1_word[1] : pn1_word[0];
  assign tbl_pat_data = pat_set_q[MCH_RAM_LAT-1] ? pat_word[1] : pat_word[0];
  assign tbl_pat1_data = pat1_set_q[MCH_RAM_LAT-1] ? pat1_word[1] : pat1_word[0];
  assign tbl_v_data = v_set_q[MCH_RAM_LAT-1] ? v_word[1] : v_word[0];

endmodule
