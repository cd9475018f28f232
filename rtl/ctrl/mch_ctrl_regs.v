// Register file of the burst controller behind an AXI4-Lite slave.
// A write is accepted when address and data are both valid and takes effect at the acceptance
// edge, except table writes, which are checked against the set's use at acceptance and reach
// the table arrays one cycle later. Register reads are answered one cycle after acceptance, and
// table reads of a free set once the table's RAM has returned the word.
module mch_ctrl_regs (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    regs_ctrl,
    regs_cond_cfg,
    regs_cond_stat,
    regs_shd,
    regs_status,
    regs_tset_busy,
    regs_buf_backlog,
    regs_slots_used,
    regs_rpt_event,
    regs_rpt_status,
    regs_tvalid_err,
    regs_time_err,
    regs_irq,
    regs_abort_window,
    regs_abort_burst,
    regs_tw_valid,
    regs_tw_set,
    regs_tw_sel,
    regs_tw_index,
    regs_tw_data,
    regs_tr_valid,
    regs_tr_set,
    regs_tr_sel,
    regs_tr_index,
    regs_tr_data
);

  parameter SYNC_ONLY = 0;

  `include "mch_all.vh"
  `include "mch_ctrl.vh"

  input wire clk;
  input wire rst_n;
  input wire [MCH_AXI_AW-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [MCH_AXI_DW-1:0] s_axil_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte strobes are ignored: every register and table word is written whole.
  input wire [MCH_AXI_DW/8-1:0] s_axil_wstrb;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [MCH_AXI_AW-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [MCH_AXI_DW-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [31:0] regs_ctrl;
  output wire [MCH_CHAINS*MCH_COND_CFG_W-1:0] regs_cond_cfg;
  input wire [MCH_CHAINS*MCH_COND_STAT_W-1:0] regs_cond_stat;
  output wire [MCH_SHD_W-1:0] regs_shd;
  input wire [31:0] regs_status;
  input wire [MCH_TSET_NUM-1:0] regs_tset_busy;
  input wire [MCH_BUF_PEAK_BACKLOG_W-1:0] regs_buf_backlog;
  input wire [MCH_BUF_PEAK_SLOTS_W-1:0] regs_slots_used;
  input wire regs_rpt_event;
  input wire [MCH_STATUS_W-1:0] regs_rpt_status;
  input wire [MCH_CHAINS-1:0] regs_tvalid_err;
  input wire regs_time_err;
  output wire regs_irq;
  output wire regs_abort_window;
  output wire regs_abort_burst;
  output wire regs_tw_valid;
  output wire regs_tw_set;
  output wire [MCH_TBL_SEL_W-1:0] regs_tw_sel;
  output wire [MCH_TBL_IDX_W-1:0] regs_tw_index;
  output wire [31:0] regs_tw_data;
  output wire regs_tr_valid;
  output wire regs_tr_set;
  output wire [MCH_TBL_SEL_W-1:0] regs_tr_sel;
  output wire [MCH_TBL_IDX_W-1:0] regs_tr_index;
  input wire [31:0] regs_tr_data;

  localparam integer WORD_W = MCH_AXI_AW - 2;
  localparam [31:0] ALL_CHAINS = {{(32 - MCH_CHAINS) {1'b0}}, {MCH_CHAINS{1'b1}}};
  localparam [31:0] CTRL_MASK = (32'd1 << MCH_CTRL_ENABLE_BIT) | (ALL_CHAINS << MCH_CTRL_CHAIN_EN_LSB);
  localparam [31:0] CHAIN_ERR_MASK = (32'd1 << MCH_CHAIN_ERR_TIME_BIT) | ALL_CHAINS;
  localparam [3:0] COND_RW_WORDS = MCH_COND_WORDS[3:0];
  localparam [3:0] COND_RO_FIRST = MCH_COND_GAIN_RO[3:0];
  localparam [3:0] COND_RO_LAST = MCH_COND_IQ_RO[3:0];
  localparam [WORD_W-1:0] GLOBAL_LAST = MCH_REG_BUF_PEAK[MCH_AXI_AW-1:2];

  // address fields: 256-byte blocks below the table sets, 64 bytes per conditioner chain, and
  // one 16 kB window per table set
  localparam integer BLK_LSB = 8;
  localparam integer CHAIN_LSB = 6;
  localparam integer SHD_LSB = 6;
  localparam integer TSET_LSB = 14;
  localparam integer BLK_W = MCH_AXI_AW - BLK_LSB;
  localparam integer SHD_BLK_W = MCH_AXI_AW - SHD_LSB;
  localparam integer TSET_BLK_W = MCH_AXI_AW - TSET_LSB;
  localparam [BLK_W-1:0] GLOBAL_BLK = MCH_REG_ID[MCH_AXI_AW-1:BLK_LSB];
  localparam [BLK_W-1:0] COND_BLK = MCH_REG_COND_BASE[MCH_AXI_AW-1:BLK_LSB];
  localparam [SHD_BLK_W-1:0] SHD_BLK = MCH_REG_SHD_BASE[MCH_AXI_AW-1:SHD_LSB];
  localparam [TSET_BLK_W-1:0] TSET0_BLK = MCH_REG_TSET_BASE[MCH_AXI_AW-1:TSET_LSB];
  localparam [TSET_BLK_W-1:0] TSET1_BLK = TSET0_BLK + 1'b1;

  // table regions inside a set, as byte offsets
  localparam integer OFS_W = TSET_LSB;
  localparam integer X1_END = {16'd0, MCH_TBL_X1_OFS} + 4 * MCH_TBL_X1_WORDS;
  localparam integer X2_END = {16'd0, MCH_TBL_X2_OFS} + 4 * MCH_TBL_X2_WORDS;
  localparam integer PN_END = {16'd0, MCH_TBL_PN_OFS} + 4 * MCH_TBL_PN_WORDS;
  localparam integer PAT_END = {16'd0, MCH_TBL_PAT_OFS} + 4 * MCH_TBL_PAT_WORDS;
  localparam [OFS_W-1:0] X1_LO = MCH_TBL_X1_OFS[OFS_W-1:0];
  localparam [OFS_W-1:0] X1_HI = X1_END[OFS_W-1:0];
  localparam [OFS_W-1:0] X2_LO = MCH_TBL_X2_OFS[OFS_W-1:0];
  localparam [OFS_W-1:0] X2_HI = X2_END[OFS_W-1:0];
  localparam [OFS_W-1:0] PN_LO = MCH_TBL_PN_OFS[OFS_W-1:0];
  localparam [OFS_W-1:0] PN_HI = PN_END[OFS_W-1:0];
  localparam [OFS_W-1:0] PAT_LO = MCH_TBL_PAT_OFS[OFS_W-1:0];
  localparam [OFS_W-1:0] PAT_HI = PAT_END[OFS_W-1:0];
  localparam [OFS_W-1:0] V_LO = MCH_TBL_V_OFS[OFS_W-1:0];
  localparam integer DEC_W = 1 + MCH_TBL_SEL_W + MCH_TBL_IDX_W;

  integer c;

  // table of a byte offset inside a set: {mapped, table, word or v entry}
  // The byte bits of an offset and its top bit, beyond every table's index, are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [DEC_W-1:0] table_decode(input [OFS_W-1:0] ofs);
    reg [OFS_W-1:0] rel;
    begin
      rel = {OFS_W{1'b0}};
      table_decode = {1'b0, MCH_TBL_SEL_X1, {MCH_TBL_IDX_W{1'b0}}};
      if (ofs < X1_HI) begin
        rel = ofs - X1_LO;
        table_decode = {1'b1, MCH_TBL_SEL_X1, rel[MCH_TBL_IDX_W+1:2]};
      end else if ((ofs >= X2_LO) && (ofs < X2_HI)) begin
        rel = ofs - X2_LO;
        table_decode = {1'b1, MCH_TBL_SEL_X2, rel[MCH_TBL_IDX_W+1:2]};
      end else if ((ofs >= PN_LO) && (ofs < PN_HI)) begin
        rel = ofs - PN_LO;
        table_decode = {1'b1, MCH_TBL_SEL_PN, rel[MCH_TBL_IDX_W+1:2]};
      end else if ((ofs >= PAT_LO) && (ofs < PAT_HI)) begin
        rel = ofs - PAT_LO;
        table_decode = {1'b1, MCH_TBL_SEL_PAT, rel[MCH_TBL_IDX_W+1:2]};
      end else if (ofs >= V_LO) begin
        rel = ofs - V_LO;
        table_decode = {1'b1, rel[2] ? MCH_TBL_SEL_VHI : MCH_TBL_SEL_VLO, rel[MCH_TBL_IDX_W+2:3]};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // register state
  reg [31:0] ctrl_q;
  reg [31:0] cond_q[0:MCH_CHAINS*MCH_COND_WORDS-1];
  reg [31:0] shd_q[0:MCH_SHD_WORDS-1];
  reg [MCH_IRQ_W-1:0] irq_status_q;
  reg [MCH_IRQ_W-1:0] irq_enable_q;
  reg [31:0] chain_err_q;
  reg irq_q;
  reg abort_window_q;
  reg abort_burst_q;
  reg bvalid_q;
  reg [1:0] bresp_q;
  reg rvalid_q;
  reg [1:0] rresp_q;
  reg [31:0] rdata_q;
  reg tw_valid_q;
  reg tw_set_q;
  reg [MCH_TBL_SEL_W-1:0] tw_sel_q;
  reg [MCH_TBL_IDX_W-1:0] tw_index_q;
  reg [31:0] tw_data_q;
  reg [MCH_RAM_LAT:0] tr_pipe_q;
  reg tr_set_q;
  reg [MCH_TBL_SEL_W-1:0] tr_sel_q;
  reg [MCH_TBL_IDX_W-1:0] tr_index_q;

  wire tr_busy = |tr_pipe_q;

  // write handshake
  wire write_take = rst_n & s_axil_awvalid & s_axil_wvalid & ~bvalid_q;

  assign s_axil_awready = rst_n & s_axil_wvalid & ~bvalid_q;
  assign s_axil_wready  = rst_n & s_axil_awvalid & ~bvalid_q;

  // write decode
  wire [WORD_W-1:0] wr_word = s_axil_awaddr[MCH_AXI_AW-1:2];
  wire [BLK_W-1:0] wr_blk = s_axil_awaddr[MCH_AXI_AW-1:BLK_LSB];
  wire wr_global = (wr_blk == GLOBAL_BLK) & (wr_word <= GLOBAL_LAST);
  wire wr_cond_blk = (wr_blk == COND_BLK);
  wire [1:0] wr_cond_chain = s_axil_awaddr[BLK_LSB-1:CHAIN_LSB];
  wire [3:0] wr_cond_word = s_axil_awaddr[CHAIN_LSB-1:2];
  wire wr_cond_rw = wr_cond_blk & (wr_cond_word < COND_RW_WORDS);
  wire wr_cond_ro = wr_cond_blk & (wr_cond_word >= COND_RO_FIRST) & (wr_cond_word <= COND_RO_LAST);
  wire wr_shd = (s_axil_awaddr[MCH_AXI_AW-1:SHD_LSB] == SHD_BLK);
  wire [3:0] wr_shd_word = s_axil_awaddr[SHD_LSB-1:2];

  wire [TSET_BLK_W-1:0] wr_tset_blk = s_axil_awaddr[MCH_AXI_AW-1:TSET_LSB];
  wire wr_tset_hit = (wr_tset_blk == TSET0_BLK) | (wr_tset_blk == TSET1_BLK);
  wire wr_tset = (wr_tset_blk == TSET1_BLK);
  wire [DEC_W-1:0] wr_dec = table_decode(s_axil_awaddr[OFS_W-1:0]);
  wire wr_table_map = wr_tset_hit & wr_dec[DEC_W-1];
  wire wr_table_busy = regs_tset_busy[wr_tset];
  wire wr_table_ok = wr_table_map & ~wr_table_busy;
  wire wr_mapped = wr_global | wr_cond_rw | wr_cond_ro | wr_shd | wr_table_map;
  wire wr_error = ~wr_mapped | (wr_table_map & wr_table_busy);

  wire wr_hit_global = write_take & wr_global;
  wire wr_hit_ctrl = wr_hit_global & (wr_word == MCH_REG_CTRL[MCH_AXI_AW-1:2]);
  wire wr_hit_irq_status = wr_hit_global & (wr_word == MCH_REG_IRQ_STATUS[MCH_AXI_AW-1:2]);
  wire wr_hit_irq_enable = wr_hit_global & (wr_word == MCH_REG_IRQ_ENABLE[MCH_AXI_AW-1:2]);
  wire wr_hit_chain_err = wr_hit_global & (wr_word == MCH_REG_CHAIN_ERR[MCH_AXI_AW-1:2]);
  wire wr_hit_abort = wr_hit_global & (wr_word == MCH_REG_ABORT[MCH_AXI_AW-1:2]);
  wire wr_hit_buf_peak = wr_hit_global & (wr_word == MCH_REG_BUF_PEAK[MCH_AXI_AW-1:2]);

  // read decode
  wire [WORD_W-1:0] rd_word = s_axil_araddr[MCH_AXI_AW-1:2];
  wire [BLK_W-1:0] rd_blk = s_axil_araddr[MCH_AXI_AW-1:BLK_LSB];
  wire rd_global = (rd_blk == GLOBAL_BLK) & (rd_word <= GLOBAL_LAST);
  wire rd_cond_blk = (rd_blk == COND_BLK);
  wire [1:0] rd_cond_chain = s_axil_araddr[BLK_LSB-1:CHAIN_LSB];
  wire [3:0] rd_cond_word = s_axil_araddr[CHAIN_LSB-1:2];
  wire rd_cond_rw = rd_cond_blk & (rd_cond_word < COND_RW_WORDS);
  wire rd_cond_ro = rd_cond_blk & (rd_cond_word >= COND_RO_FIRST) & (rd_cond_word <= COND_RO_LAST);
  wire rd_shd = (s_axil_araddr[MCH_AXI_AW-1:SHD_LSB] == SHD_BLK);
  wire [3:0] rd_shd_word = s_axil_araddr[SHD_LSB-1:2];

  wire [TSET_BLK_W-1:0] rd_tset_blk = s_axil_araddr[MCH_AXI_AW-1:TSET_LSB];
  wire rd_tset_hit = (rd_tset_blk == TSET0_BLK) | (rd_tset_blk == TSET1_BLK);
  wire rd_tset = (rd_tset_blk == TSET1_BLK);
  wire [DEC_W-1:0] rd_dec = table_decode(s_axil_araddr[OFS_W-1:0]);
  wire rd_table_map = rd_tset_hit & rd_dec[DEC_W-1];
  wire rd_table_go = rd_table_map & ~regs_tset_busy[rd_tset];
  wire rd_mapped = rd_global | rd_cond_rw | rd_cond_ro | rd_shd | rd_table_map;
  wire rd_error = ~rd_mapped | (rd_table_map & ~rd_table_go);

  // A table-set read is not accepted in the cycle of a write, so the two never need one table
  // port in the same cycle, and the read sees every write accepted before it.
  wire read_ready = rst_n & ~rvalid_q & ~tr_busy & ~(rd_tset_hit & write_take);
  wire read_take = read_ready & s_axil_arvalid;

  assign s_axil_arready = read_ready;

  // sticky events
  reg [MCH_IRQ_W-1:0] irq_set;
  always @(*) begin
    irq_set = {MCH_IRQ_W{1'b0}};
    if (regs_rpt_event) begin
      irq_set[MCH_IRQ_REPORT]   = 1'b1;
      irq_set[MCH_IRQ_TIMEOUT]  = (regs_rpt_status == MCH_STATUS_TIMEOUT);
      irq_set[MCH_IRQ_INVALID]  = (regs_rpt_status == MCH_STATUS_INVALID);
      irq_set[MCH_IRQ_LATE]     = (regs_rpt_status == MCH_STATUS_LATE);
      irq_set[MCH_IRQ_ABORT]    = (regs_rpt_status == MCH_STATUS_ABORT);
      irq_set[MCH_IRQ_OVERFLOW] = (regs_rpt_status == MCH_STATUS_OVERFLOW);
    end
    irq_set[MCH_IRQ_TVALID_ERR] = |regs_tvalid_err;
    irq_set[MCH_IRQ_TIME_ERR]   = regs_time_err;
  end

  wire [31:0] chain_err_set = ({31'd0, regs_time_err} << MCH_CHAIN_ERR_TIME_BIT)
      | {{(32 - MCH_CHAINS) {1'b0}}, regs_tvalid_err};

  // global and sticky registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= MCH_CTRL_RESET;
      irq_status_q <= {MCH_IRQ_W{1'b0}};
      irq_enable_q <= {MCH_IRQ_W{1'b0}};
      chain_err_q <= 32'd0;
      irq_q <= 1'b0;
      abort_window_q <= 1'b0;
      abort_burst_q <= 1'b0;
    end else begin
      if (wr_hit_ctrl) begin
        ctrl_q <= s_axil_wdata & CTRL_MASK;
      end
      if (wr_hit_irq_enable) begin
        irq_enable_q <= s_axil_wdata[MCH_IRQ_W-1:0];
      end
      irq_status_q <= (irq_status_q & ~(wr_hit_irq_status ? s_axil_wdata[MCH_IRQ_W-1:0] : {MCH_IRQ_W{1'b0}}))
          | irq_set;
      chain_err_q <= ((chain_err_q & ~(wr_hit_chain_err ? s_axil_wdata : 32'd0)) | chain_err_set)
          & CHAIN_ERR_MASK;
      irq_q <= |(irq_status_q & irq_enable_q);
      abort_window_q <= wr_hit_abort & s_axil_wdata[MCH_ABORT_WINDOW_BIT];
      abort_burst_q <= wr_hit_abort & s_axil_wdata[MCH_ABORT_BURST_BIT];
    end
  end

  // high-water marks, cleared by any write to BUF_PEAK
  reg [MCH_BUF_PEAK_BACKLOG_W-1:0] peak_backlog_q;
  reg [  MCH_BUF_PEAK_SLOTS_W-1:0] peak_slots_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_backlog_q <= {MCH_BUF_PEAK_BACKLOG_W{1'b0}};
      peak_slots_q   <= {MCH_BUF_PEAK_SLOTS_W{1'b0}};
    end else if (wr_hit_buf_peak) begin
      peak_backlog_q <= {MCH_BUF_PEAK_BACKLOG_W{1'b0}};
      peak_slots_q   <= {MCH_BUF_PEAK_SLOTS_W{1'b0}};
    end else begin
      if (regs_buf_backlog > peak_backlog_q) begin
        peak_backlog_q <= regs_buf_backlog;
      end
      if (regs_slots_used > peak_slots_q) begin
        peak_slots_q <= regs_slots_used;
      end
    end
  end

  reg [31:0] buf_peak_word;

  always @(*) begin
    buf_peak_word = 32'd0;
    buf_peak_word[MCH_BUF_PEAK_BACKLOG_LSB+:MCH_BUF_PEAK_BACKLOG_W] = peak_backlog_q;
    buf_peak_word[MCH_BUF_PEAK_SLOTS_LSB+:MCH_BUF_PEAK_SLOTS_W] = peak_slots_q;
  end

  // conditioner and shadow words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < MCH_CHAINS; c = c + 1) begin
        cond_q[c*MCH_COND_WORDS+MCH_COND_CTRL] <= MCH_COND_RESET_CTRL;
        cond_q[c*MCH_COND_WORDS+MCH_COND_DC] <= MCH_COND_RESET_DC;
        cond_q[c*MCH_COND_WORDS+MCH_COND_IQ_A] <= MCH_COND_RESET_IQ_A;
        cond_q[c*MCH_COND_WORDS+MCH_COND_IQ_B] <= MCH_COND_RESET_IQ_B;
        cond_q[c*MCH_COND_WORDS+MCH_COND_AGC_TARGET] <= MCH_COND_RESET_AGC_TARGET;
        cond_q[c*MCH_COND_WORDS+MCH_COND_AGC_TIMING] <= MCH_COND_RESET_AGC_TIMING;
        cond_q[c*MCH_COND_WORDS+MCH_COND_AGC_SETTLE] <= MCH_COND_RESET_AGC_SETTLE;
        cond_q[c*MCH_COND_WORDS+MCH_COND_METER] <= MCH_COND_RESET_METER;
      end
      shd_q[MCH_SHD_EDGE_X] <= MCH_SHD_RESET_EDGE_X;
      shd_q[MCH_SHD_EDGE_Y] <= MCH_SHD_RESET_EDGE_Y;
      shd_q[MCH_SHD_BACKOFF] <= MCH_SHD_RESET_BACKOFF;
      shd_q[MCH_SHD_SPAN] <= MCH_SHD_RESET_SPAN;
      shd_q[MCH_SHD_THRESH] <= MCH_SHD_RESET_THRESH;
      shd_q[MCH_SHD_FRAC_WEIGHTS] <= MCH_SHD_RESET_FRAC_WEIGHTS;
      shd_q[MCH_SHD_FINE_THRESH] <= MCH_SHD_RESET_FINE_THRESH;
      shd_q[MCH_SHD_CE_FIR0] <= MCH_SHD_RESET_CE_FIR0;
      shd_q[MCH_SHD_CE_FIR1] <= MCH_SHD_RESET_CE_FIR1;
      shd_q[MCH_SHD_CE_UPDATE] <= MCH_SHD_RESET_CE_UPDATE;
      shd_q[MCH_SHD_PILOT_BOOST] <= MCH_SHD_RESET_PILOT_BOOST;
      shd_q[MCH_SHD_TRK_LOOP] <= MCH_SHD_RESET_TRK_LOOP;
      shd_q[MCH_SHD_TRK_HYST] <= MCH_SHD_RESET_TRK_HYST;
      shd_q[MCH_SHD_LLR_SCALE] <= MCH_SHD_RESET_LLR_SCALE;
      shd_q[MCH_SHD_DET_SCALE] <= MCH_SHD_RESET_DET_SCALE;
      shd_q[MCH_SHD_DET_FLOOR] <= MCH_SHD_RESET_DET_FLOOR;
    end else begin
      if (write_take & wr_cond_rw) begin
        cond_q[{wr_cond_chain, wr_cond_word[2:0]}] <= s_axil_wdata;
      end
      if (write_take & wr_shd) begin
        shd_q[wr_shd_word] <= s_axil_wdata;
      end
    end
  end

  // write response and table write stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q <= MCH_RESP_OKAY;
      tw_valid_q <= 1'b0;
    end else begin
      if (write_take) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wr_error ? MCH_RESP_SLVERR : MCH_RESP_OKAY;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
      tw_valid_q <= write_take & wr_table_ok;
    end
  end

  always @(posedge clk) begin
    if (write_take) begin
      tw_set_q   <= wr_tset;
      tw_sel_q   <= wr_dec[MCH_TBL_IDX_W+:MCH_TBL_SEL_W];
      tw_index_q <= wr_dec[MCH_TBL_IDX_W-1:0];
      tw_data_q  <= s_axil_wdata;
    end
  end

  wire [31:0] build_word = {
    MCH_CHAINS[7:0], MCH_DESCQ_DEPTH[7:0], MCH_CTX_NUM[7:0], 7'd0, (SYNC_ONLY != 0)
  };

  reg [31:0] rd_value;
  reg [MCH_COND_STAT_W-1:0] rd_stat_chain;

  always @(*) begin
    rd_value = 32'd0;
    rd_stat_chain = regs_cond_stat[rd_cond_chain*MCH_COND_STAT_W+:MCH_COND_STAT_W];
    if (rd_global) begin
      case (rd_word)
        MCH_REG_ID[MCH_AXI_AW-1:2]: rd_value = MCH_ID_VALUE;
        MCH_REG_BUILD[MCH_AXI_AW-1:2]: rd_value = build_word;
        MCH_REG_CTRL[MCH_AXI_AW-1:2]: rd_value = ctrl_q;
        MCH_REG_STATUS[MCH_AXI_AW-1:2]: rd_value = regs_status;
        MCH_REG_IRQ_STATUS[MCH_AXI_AW-1:2]: rd_value = {{(32 - MCH_IRQ_W) {1'b0}}, irq_status_q};
        MCH_REG_IRQ_ENABLE[MCH_AXI_AW-1:2]: rd_value = {{(32 - MCH_IRQ_W) {1'b0}}, irq_enable_q};
        MCH_REG_CHAIN_ERR[MCH_AXI_AW-1:2]: rd_value = chain_err_q;
        MCH_REG_BUF_PEAK[MCH_AXI_AW-1:2]: rd_value = buf_peak_word;
        MCH_REG_TABLE_BUSY[MCH_AXI_AW-1:2]:
        rd_value = {{(32 - MCH_TSET_NUM) {1'b0}}, regs_tset_busy};
        default: rd_value = 32'd0;
      endcase
    end else if (rd_cond_rw) begin
      rd_value = cond_q[{rd_cond_chain, rd_cond_word[2:0]}];
    end else if (rd_cond_ro) begin
      case (rd_cond_word)
        MCH_COND_GAIN_RO[3:0]: rd_value = rd_stat_chain[0+:32];
        MCH_COND_PWR_RO[3:0]: rd_value = rd_stat_chain[32+:32];
        MCH_COND_I2_RO[3:0]: rd_value = rd_stat_chain[64+:32];
        MCH_COND_Q2_RO[3:0]: rd_value = rd_stat_chain[96+:32];
        default: rd_value = rd_stat_chain[128+:32];
      endcase
    end else if (rd_shd) begin
      rd_value = shd_q[rd_shd_word];
    end
  end

  // read response: registers in the next cycle, table words when the RAM returns them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q  <= 1'b0;
      rresp_q   <= MCH_RESP_OKAY;
      rdata_q   <= 32'd0;
      tr_pipe_q <= {(MCH_RAM_LAT + 1) {1'b0}};
    end else begin
      tr_pipe_q <= {tr_pipe_q[MCH_RAM_LAT-1:0], read_take & rd_table_go};
      if (read_take & ~rd_table_go) begin
        rvalid_q <= 1'b1;
        rresp_q  <= rd_error ? MCH_RESP_SLVERR : MCH_RESP_OKAY;
        rdata_q  <= rd_error ? 32'd0 : rd_value;
      end else if (tr_pipe_q[MCH_RAM_LAT]) begin
        rvalid_q <= 1'b1;
        rresp_q  <= MCH_RESP_OKAY;
        rdata_q  <= regs_tr_data;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (read_take) begin
      tr_set_q   <= rd_tset;
      tr_sel_q   <= rd_dec[MCH_TBL_IDX_W+:MCH_TBL_SEL_W];
      tr_index_q <= rd_dec[MCH_TBL_IDX_W-1:0];
    end
  end

  // outputs
  genvar g;
  generate
    for (g = 0; g < MCH_CHAINS * MCH_COND_WORDS; g = g + 1) begin : g_cond_out
      assign regs_cond_cfg[g*32+:32] = cond_q[g];
    end
    for (g = 0; g < MCH_SHD_WORDS; g = g + 1) begin : g_shd_out
      assign regs_shd[g*32+:32] = shd_q[g];
    end
  endgenerate

  assign regs_ctrl = ctrl_q;
  assign regs_irq = irq_q;
  assign regs_abort_window = abort_window_q;
  assign regs_abort_burst = abort_burst_q;
  assign regs_tw_valid = tw_valid_q;
  assign regs_tw_set = tw_set_q;
  assign regs_tw_sel = tw_sel_q;
  assign regs_tw_index = tw_index_q;
  assign regs_tw_data = tw_data_q;
  assign regs_tr_valid = tr_pipe_q[0];
  assign regs_tr_set = tr_set_q;
  assign regs_tr_sel = tr_sel_q;
  assign regs_tr_index = tr_index_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp = rresp_q;
  assign s_axil_rdata = rdata_q;

endmodule
