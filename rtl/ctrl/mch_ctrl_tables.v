// Both table sets of the burst controller and their read ports.
// Every table of every set is its own array, so software can load the free set while the
// datapath reads the set in use. A write has priority over a read of the same single-port
// array; that read is never for a set in use, because the register file refuses such writes.
module mch_ctrl_tables (
    clk,
    rst_n,
    tbl_wr_valid,
    tbl_wr_set,
    tbl_wr_sel,
    tbl_wr_index,
    tbl_wr_data,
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
  reg [MCH_RAM_LAT-1:0] v_set_d;
  reg [MCH_RAM_LAT-1:0] x1_set_d;
  reg [MCH_RAM_LAT-1:0] x2_set_d;
  reg [MCH_RAM_LAT-1:0] pn0_set_d;
  reg [MCH_RAM_LAT-1:0] pn1_set_d;
  reg [MCH_RAM_LAT-1:0] pat_set_d;
  reg [MCH_RAM_LAT-1:0] pat1_set_d;
  reg [X1_SEL_W-1:0] x1_lane_s1;
  reg [X1_SEL_W-1:0] x1_lane_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_set_d <= {MCH_RAM_LAT{1'b0}};
      x1_set_d <= {MCH_RAM_LAT{1'b0}};
      x2_set_d <= {MCH_RAM_LAT{1'b0}};
      pn0_set_d <= {MCH_RAM_LAT{1'b0}};
      pn1_set_d <= {MCH_RAM_LAT{1'b0}};
      pat_set_d <= {MCH_RAM_LAT{1'b0}};
      pat1_set_d <= {MCH_RAM_LAT{1'b0}};
      x1_lane_s1 <= {X1_SEL_W{1'b0}};
      x1_lane_s2 <= {X1_SEL_W{1'b0}};
    end else begin
      v_set_d <= {v_set_d[MCH_RAM_LAT-2:0], tbl_v_set};
      x1_set_d <= {x1_set_d[MCH_RAM_LAT-2:0], tbl_x1_set};
      x2_set_d <= {x2_set_d[MCH_RAM_LAT-2:0], tbl_x2_set};
      pn0_set_d <= {pn0_set_d[MCH_RAM_LAT-2:0], tbl_pn0_set};
      pn1_set_d <= {pn1_set_d[MCH_RAM_LAT-2:0], tbl_pn1_set};
      pat_set_d <= {pat_set_d[MCH_RAM_LAT-2:0], tbl_pat_set};
      pat1_set_d <= {pat1_set_d[MCH_RAM_LAT-2:0], tbl_pat1_set};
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
          .ram_raddr(tbl_x1_addr[MCH_TBL_X1_AW-1:X1_SEL_W]),
          .ram_rdata(x1_word[s])
      );

      // full-band codes
      mch_ram_sp #(
          .DEPTH(MCH_TBL_X2_WORDS),
          .WIDTH(MCH_TBL_X2_DW),
          .AW(MCH_TBL_X2_AW)
      ) u_x2 (
          .clk(clk),
          .ram_en(1'b1),
          .ram_we(x2_we),
          .ram_addr(x2_we ? tbl_wr_index[MCH_TBL_X2_AW-1:0] : tbl_x2_addr),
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
          .ram_raddr(tbl_pn0_addr),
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
          .ram_raddr(tbl_pat_addr),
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
          .ram_addr(v_we ? tbl_wr_index[MCH_TBL_V_AW-1:0] : tbl_v_addr),
          .ram_wdata({tbl_wr_data[V_HI_W-1:0], v_low_q}),
          .ram_rdata(v_word[s])
      );
    end
  endgenerate

  // set and lane selection after the output registers
  wire [31:0] x1_sel_word = x1_set_d[MCH_RAM_LAT-1] ? x1_word[1] : x1_word[0];

  assign tbl_x1_data = x1_sel_word[x1_lane_s2*MCH_QPSK_W+:MCH_QPSK_W];
  assign tbl_x2_data = x2_set_d[MCH_RAM_LAT-1] ? x2_word[1] : x2_word[0];
  assign tbl_pn0_data = pn0_set_d[MCH_RAM_LAT-1] ? pn0_word[1] : pn0_word[0];
  assign tbl_pn1_data = pn1_set_d[MCH_RAM_LAT-1] ? pn1_word[1] : pn1_word[0];
  assign tbl_pat_data = pat_set_d[MCH_RAM_LAT-1] ? pat_word[1] : pat_word[0];
  assign tbl_pat1_data = pat1_set_d[MCH_RAM_LAT-1] ? pat1_word[1] : pat1_word[0];
  assign tbl_v_data = v_set_d[MCH_RAM_LAT-1] ? v_word[1] : v_word[0];

endmodule
