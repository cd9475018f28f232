// Cover points of the verification plan, seen at the block's ports, and the report order
module mch_cover_chk (
    clk,
    rst_n,
    s_desc_tdata,
    s_desc_tvalid,
    s_desc_tready,
    m_rpt_tdata,
    m_rpt_tvalid,
    m_rpt_tready,
    out_tvalid,
    out_tready
);

  parameter integer FULL = 1;

  `include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire [MCH_DESC_W-1:0] s_desc_tdata;
  input wire s_desc_tvalid;
  input wire s_desc_tready;
  input wire [MCH_RPT_W-1:0] m_rpt_tdata;
  input wire m_rpt_tvalid;
  input wire m_rpt_tready;
  input wire out_tvalid;
  input wire out_tready;

  localparam integer ModW = 2;

  bit [MCH_DESC_W-1:0] pending[$];
  bit [MCH_DESC_W-1:0] head_desc;
  bit order_error;

  // burst that ended with a report, one cycle later
  bit report_q;
  bit [MCH_STATUS_W-1:0] status_q;
  bit [MCH_FLAGS_W-1:0] flags_q;
  bit slips_q;
  bit stuffs_q;
  bit [MCH_NLOG2_W-1:0] nlog2_q;
  bit [ModW-1:0] mod_q;
  bit [2:0] chain_count_q;
  bit [MCH_PAIRS_W-1:0] pairs_q;
  bit [MCH_NLOG2_W-1:0] last_ok_nlog2_q;
  bit size_drop_q;

  wire desc_take = s_desc_tvalid && s_desc_tready;
  wire rpt_take = m_rpt_tvalid && m_rpt_tready;
  wire [MCH_STATUS_W-1:0] rpt_status = m_rpt_tdata[MCH_RPT_STATUS_LSB+:MCH_STATUS_W];
  wire [MCH_DESC_TAG_W-1:0] rpt_tag = m_rpt_tdata[MCH_RPT_TAG_LSB+:MCH_DESC_TAG_W];

  function automatic [2:0] count_chains(input [MCH_CHAINS-1:0] mask);
    integer c;
    count_chains = 3'd0;
    for (c = 0; c < MCH_CHAINS; c = c + 1) count_chains = count_chains + {2'd0, mask[c]};
  endfunction

  // descriptors in acceptance order, each retired by its report
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      report_q <= 1'b0;
      order_error <= 1'b0;
      last_ok_nlog2_q <= '0;
      size_drop_q <= 1'b0;
    end else begin
      report_q <= 1'b0;
      order_error <= 1'b0;
      size_drop_q <= 1'b0;
      if (rpt_take) begin
        if (pending.size() == 0) begin
          order_error <= 1'b1;
        end else begin
          head_desc = pending.pop_front();
          order_error <= head_desc[MCH_DESC_TAG_LSB+:MCH_DESC_TAG_W] != rpt_tag;
          report_q <= 1'b1;
          status_q <= rpt_status;
          flags_q <= m_rpt_tdata[MCH_RPT_FLAGS_LSB+:MCH_FLAGS_W];
          slips_q <= |m_rpt_tdata[MCH_RPT_SLIPS_LSB+:MCH_RPT_COUNT_W];
          stuffs_q <= |m_rpt_tdata[MCH_RPT_STUFFS_LSB+:MCH_RPT_COUNT_W];
          nlog2_q <= head_desc[MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W];
          mod_q <= head_desc[MCH_DESC_MOD_LSB+:ModW];
          chain_count_q <= count_chains(head_desc[MCH_DESC_CHAINS_LSB+:MCH_CHAINS]);
          pairs_q <= head_desc[MCH_DESC_PAIRS_LSB+:MCH_PAIRS_W];
          if (rpt_status == MCH_STATUS_OK) begin
            last_ok_nlog2_q <= head_desc[MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W];
            size_drop_q <= last_ok_nlog2_q == 4'd12 &&
                head_desc[MCH_DESC_NLOG2_LSB+:MCH_NLOG2_W] == 4'd8;
          end
        end
      end
      if (desc_take) pending.push_back(s_desc_tdata);
    end
  end

  wire ok_q = report_q && status_q == MCH_STATUS_OK;

  // one report per accepted descriptor, in descriptor order
  report_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_error);

  // report status
  cover_ok :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q);
  cover_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) report_q && status_q == MCH_STATUS_TIMEOUT);
  cover_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) report_q && status_q == MCH_STATUS_INVALID);
  cover_late :
  cover property (@(posedge clk) disable iff (!rst_n) report_q && status_q == MCH_STATUS_LATE);
  cover_abort :
  cover property (@(posedge clk) disable iff (!rst_n) report_q && status_q == MCH_STATUS_ABORT);
  cover_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) report_q && status_q == MCH_STATUS_OVERFLOW);

  // report flags
  cover_agc_step :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && flags_q[MCH_FLAG_AGC_STEP]);
  cover_fine_shift :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && flags_q[MCH_FLAG_FINE_SHIFT]);

  // window slip and stuff in a demodulated burst
  cover_slip :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && slips_q);
  cover_stuff :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && stuffs_q);

  // numerology of demodulated bursts
  cover_size_256 :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && nlog2_q == 4'd8);
  cover_size_512 :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && nlog2_q == 4'd9);
  cover_size_1024 :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && nlog2_q == 4'd10);
  cover_size_2048 :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && nlog2_q == 4'd11);
  cover_size_4096 :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && nlog2_q == 4'd12);
  cover_size_4096_to_256 :
  cover property (@(posedge clk) disable iff (!rst_n) size_drop_q);

  cover_chains_1 :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && chain_count_q == 3'd1);
  cover_chains_2 :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && chain_count_q == 3'd2);
  cover_chains_3 :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && chain_count_q == 3'd3);
  cover_chains_4 :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && chain_count_q == 3'd4);

  cover_pairs_5 :
  cover property (@(posedge clk) disable iff (!rst_n) ok_q && pairs_q == 3'd5);

  // modulation matters only where the equalizer and demapper run
  generate
    if (FULL != 0) begin : g_mod
      cover_mod_qpsk :
      cover property (@(posedge clk) disable iff (!rst_n) ok_q && mod_q == MCH_MOD_QPSK);
      cover_mod_qam16 :
      cover property (@(posedge clk) disable iff (!rst_n) ok_q && mod_q == MCH_MOD_QAM16);
      cover_mod_qam64 :
      cover property (@(posedge clk) disable iff (!rst_n) ok_q && mod_q == MCH_MOD_QAM64);
      cover_mod_qam256 :
      cover property (@(posedge clk) disable iff (!rst_n) ok_q && mod_q == MCH_MOD_QAM256);
    end
  endgenerate

  // stalls at the ports
  cover_desc_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) s_desc_tvalid && !s_desc_tready);
  cover_report_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_rpt_tvalid && !m_rpt_tready);
  cover_output_stall :
  cover property (@(posedge clk) disable iff (!rst_n) out_tvalid && !out_tready);

endmodule
