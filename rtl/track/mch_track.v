// Tracking: per data symbol, pilot phase estimate at the FFT output and the phase-ramp
// correction of the same symbol in natural order, with the per-context frequency and
// sampling loops. This level holds the pilot snapshot banks and joins the estimate and
// output halves.
module mch_track (
    clk,
    rst_n,
    track_in_take,
    track_in_ready,
    track_in_data,
    track_in_bin,
    track_in_first,
    track_in_last,
    track_in_tag,
    track_nat_valid,
    track_nat_ready,
    track_nat_data,
    track_nat_bin,
    track_nat_first,
    track_nat_last,
    track_nat_tag,
    track_g_valid,
    track_g_ctx,
    track_g,
    track_go_valid,
    track_go_ctx,
    track_pn_set,
    track_pn_addr,
    track_pn_data,
    track_pat_set,
    track_pat_addr,
    track_pat_data,
    track_snap_valid,
    track_snap_bank,
    track_snap_odd,
    track_snap_idx,
    track_snap_data,
    track_ctx_id,
    track_ctx_rec,
    track_cy_valid,
    track_cy_ready,
    track_cy_data,
    track_cy_bin,
    track_cy_class,
    track_cy_first,
    track_cy_last,
    track_cy_tag,
    track_cor_valid,
    track_cor_ctx,
    track_cor_sym,
    track_cor_freq,
    track_cor_slip,
    track_res_valid,
    track_res_ctx,
    track_res_slips,
    track_res_stuffs
);

  `include "mch_all.vh"
  `include "mch_track.vh"

  input wire clk;
  input wire rst_n;
  input wire track_in_take;
  output wire track_in_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_in_data;
  input wire [MCH_BIN_W-1:0] track_in_bin;
  input wire track_in_first;
  input wire track_in_last;
  input wire [MCH_TAG_W-1:0] track_in_tag;
  input wire track_nat_valid;
  output wire track_nat_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_nat_data;
  input wire [MCH_BIN_W-1:0] track_nat_bin;
  input wire track_nat_first;
  input wire track_nat_last;
  input wire [MCH_TAG_W-1:0] track_nat_tag;
  input wire track_g_valid;
  input wire [MCH_CTX_W-1:0] track_g_ctx;
  input wire [MCH_G_W-1:0] track_g;
  input wire track_go_valid;
  input wire [MCH_CTX_W-1:0] track_go_ctx;
  output wire track_pn_set;
  output wire [MCH_TBL_PN_AW-1:0] track_pn_addr;
  input wire [MCH_TBL_PN_DW-1:0] track_pn_data;
  output wire track_pat_set;
  output wire [MCH_TBL_PAT_AW-1:0] track_pat_addr;
  input wire [MCH_PAT_W-1:0] track_pat_data;
  input wire track_snap_valid;
  input wire track_snap_bank;
  input wire track_snap_odd;
  input wire [MCH_LATTICE_W-1:0] track_snap_idx;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_snap_data;
  output wire [MCH_CTX_W-1:0] track_ctx_id;
  input wire [MCH_CTX_REC_W-1:0] track_ctx_rec;
  output wire track_cy_valid;
  input wire track_cy_ready;
  output wire [MCH_CHAINS*MCH_CPLX_W-1:0] track_cy_data;
  output wire [MCH_BIN_W-1:0] track_cy_bin;
  output wire [MCH_CLASS_W-1:0] track_cy_class;
  output wire track_cy_first;
  output wire track_cy_last;
  output wire [MCH_TAG_W-1:0] track_cy_tag;
  output wire track_cor_valid;
  output wire [MCH_CTX_W-1:0] track_cor_ctx;
  output wire [MCH_SYM_W-1:0] track_cor_sym;
  output wire [MCH_PHASE_W-1:0] track_cor_freq;
  output wire [MCH_DELTA_W-1:0] track_cor_slip;
  output wire track_res_valid;
  output wire [MCH_CTX_W-1:0] track_res_ctx;
  output wire [MCH_RPT_COUNT_W-1:0] track_res_slips;
  output wire [MCH_RPT_COUNT_W-1:0] track_res_stuffs;


  localparam integer REC_W = MCH_TRK_ANG_W + MCH_TRK_RAMP_W + MCH_USED_W + MCH_DESC_PSPACE_W + MCH_PAT_W;

  wire rec_valid;
  wire [REC_W-1:0] rec_data;
  wire rec_pop;
  wire cy_done;
  wire snap_rd_en;
  wire [1:0] snap_rd_bank;
  wire [MCH_LATTICE_W-1:0] snap_rd_addr;
  reg [MCH_TRK_SNAP_W-1:0] snap_rd_data;
  reg [1:0] rd_bank_s1;
  reg [1:0] rd_bank_s2;
  wire [MCH_TRK_SNAP_BANKS*MCH_TRK_SNAP_W-1:0] bank_rdata;

  assign track_ctx_id = track_in_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W];

  mch_track_est u_est (
      .clk(clk),
      .rst_n(rst_n),
      .est_in_take(track_in_take),
      .est_in_ready(track_in_ready),
      .est_in_data(track_in_data),
      .est_in_bin(track_in_bin),
      .est_in_first(track_in_first),
      .est_in_last(track_in_last),
      .est_in_tag(track_in_tag),
      .est_ctx_rec(track_ctx_rec),
      .est_g_valid(track_g_valid),
      .est_g_ctx(track_g_ctx),
      .est_g(track_g),
      .est_go_valid(track_go_valid),
      .est_go_ctx(track_go_ctx),
      .est_pn_addr(track_pn_addr),
      .est_pn_data(track_pn_data),
      .est_pat_addr(track_pat_addr),
      .est_pat_data(track_pat_data),
      .est_pn_set(track_pn_set),
      .est_pat_set(track_pat_set),
      .est_snap_rd_en(snap_rd_en),
      .est_snap_rd_bank(snap_rd_bank),
      .est_snap_rd_addr(snap_rd_addr),
      .est_snap_rd_data(snap_rd_data),
      .est_cy_done(cy_done),
      .est_rec_valid(rec_valid),
      .est_rec_data(rec_data),
      .est_rec_pop(rec_pop),
      .est_cor_valid(track_cor_valid),
      .est_cor_ctx(track_cor_ctx),
      .est_cor_sym(track_cor_sym),
      .est_cor_freq(track_cor_freq),
      .est_cor_slip(track_cor_slip),
      .est_res_valid(track_res_valid),
      .est_res_ctx(track_res_ctx),
      .est_res_slips(track_res_slips),
      .est_res_stuffs(track_res_stuffs)
  );

  // pilot snapshot banks: {burst parity, data-symbol parity}, written by the channel estimator
  genvar b;
  generate
    for (b = 0; b < MCH_TRK_SNAP_BANKS; b = b + 1) begin : g_snap
      wire write_here;
      wire read_here;

      assign write_here = track_snap_valid & ({track_snap_bank, track_snap_odd} == b[1:0]);
      assign read_here  = snap_rd_en & (snap_rd_bank == b[1:0]);

      mch_ram_sp #(
          .DEPTH(MCH_TRK_SNAP_DEPTH),
          .WIDTH(MCH_TRK_SNAP_W),
          .AW(MCH_LATTICE_W)
      ) u_ram (
          .clk(clk),
          .ram_en(write_here | read_here),
          .ram_we(write_here),
          .ram_addr(write_here ? track_snap_idx : snap_rd_addr),
          .ram_wdata(track_snap_data),
          .ram_rdata(bank_rdata[b*MCH_TRK_SNAP_W+:MCH_TRK_SNAP_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    rd_bank_s1 <= snap_rd_bank;
    rd_bank_s2 <= rd_bank_s1;
  end

  always @(*) begin
    snap_rd_data = bank_rdata[rd_bank_s2*MCH_TRK_SNAP_W+:MCH_TRK_SNAP_W];
  end

  mch_track_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .out_nat_valid(track_nat_valid),
      .out_nat_ready(track_nat_ready),
      .out_nat_data(track_nat_data),
      .out_nat_bin(track_nat_bin),
      .out_nat_first(track_nat_first),
      .out_nat_last(track_nat_last),
      .out_nat_tag(track_nat_tag),
      .out_rec_valid(rec_valid),
      .out_rec_data(rec_data),
      .out_rec_pop(rec_pop),
      .out_cy_valid(track_cy_valid),
      .out_cy_ready(track_cy_ready),
      .out_cy_data(track_cy_data),
      .out_cy_bin(track_cy_bin),
      .out_cy_class(track_cy_class),
      .out_cy_first(track_cy_first),
      .out_cy_last(track_cy_last),
      .out_cy_tag(track_cy_tag),
      .out_cy_done(cy_done)
  );

endmodule
