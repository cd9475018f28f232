// Sync-only output formatter: per data bin each chain's corrected Y and H, with a header beat
// of noise variances at the head of every burst. Framing is shared with the equalizer.
module mch_symout (
    clk,
    rst_n,
    sym_in_valid,
    sym_in_ready,
    sym_in_y,
    sym_in_h,
    sym_in_nv,
    sym_in_class,
    sym_in_bin,
    sym_in_first,
    sym_in_last,
    sym_in_tag,
    sym_in_mask,
    m_sym_tdata,
    m_sym_tvalid,
    m_sym_tready,
    m_sym_tlast,
    m_sym_tuser,
    sym_done_valid,
    sym_done_ctx,
    sym_done_nsym
);

  `include "mch_all.vh"
  `include "mch_eqdm.vh"

  input wire clk;
  input wire rst_n;
  input wire sym_in_valid;
  output wire sym_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] sym_in_y;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] sym_in_h;
  input wire [MCH_CHAINS*MCH_NV_W-1:0] sym_in_nv;
  input wire [MCH_CLASS_W-1:0] sym_in_class;
  /* verilator lint_off UNUSEDSIGNAL */
  // the bin order is implied by the stream, so the index is not needed
  input wire [MCH_BIN_W-1:0] sym_in_bin;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sym_in_first;
  input wire sym_in_last;
  input wire [MCH_TAG_W-1:0] sym_in_tag;
  input wire [MCH_CHAINS-1:0] sym_in_mask;
  output wire [MCH_CHAINS*2*MCH_CPLX_W-1:0] m_sym_tdata;
  output wire m_sym_tvalid;
  input wire m_sym_tready;
  output wire m_sym_tlast;
  output wire [MCH_OUT_USER_W-1:0] m_sym_tuser;
  output wire sym_done_valid;
  output wire [MCH_CTX_W-1:0] sym_done_ctx;
  output wire [MCH_SYM_W-1:0] sym_done_nsym;

  localparam integer PAYLOAD_W = 2 * MCH_CHAINS * MCH_CPLX_W + MCH_CHAINS * MCH_NV_W;
  localparam integer OUT_W = MCH_CHAINS * 2 * MCH_CPLX_W;

  wire credit;

  wire item_valid;
  wire [MCH_EQ_ITEM_W-1:0] item_kind;
  wire [PAYLOAD_W-1:0] item_payload;
  wire [MCH_CHAINS-1:0] item_mask;
  wire [MCH_EQ_USER_W-1:0] item_user;
  wire item_last;
  wire item_done;
  wire [MCH_CTX_W-1:0] item_ctx;
  wire [MCH_SYM_W-1:0] item_nsym;

  reg [OUT_W-1:0] beat_data;

  mch_eqdm_frame #(
      .PAYLOAD_W(PAYLOAD_W),
      .SIDE_W(MCH_CHAINS),
      .HEADER(1)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .frm_advance(credit),
      .frm_in_valid(sym_in_valid),
      .frm_in_ready(sym_in_ready),
      .frm_in_class(sym_in_class),
      .frm_in_first(sym_in_first),
      .frm_in_last(sym_in_last),
      .frm_in_tag(sym_in_tag),
      .frm_in_payload({sym_in_nv, sym_in_h, sym_in_y}),
      .frm_in_side(sym_in_mask),
      .frm_out_valid(item_valid),
      .frm_out_kind(item_kind),
      .frm_out_payload(item_payload),
      .frm_out_side(item_mask),
      .frm_out_user(item_user),
      .frm_out_last(item_last),
      .frm_out_done(item_done),
      .frm_out_ctx(item_ctx),
      .frm_out_nsym(item_nsym)
  );

  // beat formatting
  integer c;
  always @(*) begin
    beat_data = {OUT_W{1'b0}};
    for (c = 0; c < MCH_CHAINS; c = c + 1) begin
      if (item_mask[c]) begin
        if (item_kind == MCH_EQ_ITEM_HEADER) begin
          beat_data[c*MCH_NV_W+:MCH_NV_W] =
              item_payload[2*MCH_CHAINS*MCH_CPLX_W+c*MCH_NV_W+:MCH_NV_W];
        end else if (item_kind == MCH_EQ_ITEM_DATA) begin
          beat_data[c*2*MCH_CPLX_W+:MCH_CPLX_W] = item_payload[c*MCH_CPLX_W+:MCH_CPLX_W];
          beat_data[c*2*MCH_CPLX_W+MCH_CPLX_W+:MCH_CPLX_W] =
              item_payload[MCH_CHAINS*MCH_CPLX_W+c*MCH_CPLX_W+:MCH_CPLX_W];
        end
      end
    end
  end

  // output queue
  mch_eqdm_outq #(
      .DATA_W(OUT_W),
      .DEPTH(MCH_SYM_OUTQ_DEPTH),
      .AW(MCH_SYM_OUTQ_AW)
  ) u_outq (
      .clk(clk),
      .rst_n(rst_n),
      .oq_enter(item_valid),
      .oq_credit(credit),
      .oq_push(item_valid),
      .oq_kind(item_kind),
      .oq_data(beat_data),
      .oq_user(item_user),
      .oq_last(item_last),
      .oq_done(item_done),
      .oq_ctx(item_ctx),
      .oq_nsym(item_nsym),
      .m_tdata(m_sym_tdata),
      .m_tvalid(m_sym_tvalid),
      .m_tready(m_sym_tready),
      .m_tlast(m_sym_tlast),
      .m_tuser(m_sym_tuser),
      .done_valid(sym_done_valid),
      .done_ctx(sym_done_ctx),
      .done_nsym(sym_done_nsym)
  );

endmodule
