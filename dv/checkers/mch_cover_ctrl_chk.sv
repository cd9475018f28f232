// Cover points of the verification plan seen at the controller's report port, which is the block's
module mch_cover_ctrl_chk (
    clk,
    rst_n,
    m_rpt_tdata,
    m_rpt_tvalid,
    m_rpt_tready
);

  `include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire [MCH_RPT_W-1:0] m_rpt_tdata;
  input wire m_rpt_tvalid;
  input wire m_rpt_tready;

  wire rpt_take = m_rpt_tvalid && m_rpt_tready;
  wire [MCH_STATUS_W-1:0] rpt_status = m_rpt_tdata[MCH_RPT_STATUS_LSB+:MCH_STATUS_W];
  wire [MCH_FLAGS_W-1:0] rpt_flags = m_rpt_tdata[MCH_RPT_FLAGS_LSB+:MCH_FLAGS_W];

  // window opened late, burst received
  cover_late_open :
  cover property (@(posedge clk) disable iff (!rst_n)
    rpt_take && rpt_status == MCH_STATUS_OK && rpt_flags[MCH_FLAG_LATE_OPEN]);

endmodule
