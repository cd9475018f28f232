// Context records of the burst controller, in flops, with one registered read port per consumer.
// A record is written in two steps: descriptor and shadow words when the slot is taken, and the
// binding at the window's decision. Every read port returns the record one cycle after its id.
module mch_ctrl_ctx (
    clk,
    rst_n,
    ctx_cap_valid,
    ctx_cap_slot,
    ctx_cap_desc,
    ctx_cap_shd,
    ctx_bind_valid,
    ctx_bind_slot,
    ctx_bind_ok,
    ctx_bind_timing,
    ctx_bind_frac,
    ctx_bind_peak,
    ctx_bind_flags,
    ctx_rd_id,
    ctx_rd_rec,
    ctx_all
);

  `include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire ctx_cap_valid;
  input wire [MCH_CTX_W-1:0] ctx_cap_slot;
  input wire [MCH_DESC_W-1:0] ctx_cap_desc;
  input wire [MCH_SHD_W-1:0] ctx_cap_shd;
  input wire ctx_bind_valid;
  input wire [MCH_CTX_W-1:0] ctx_bind_slot;
  input wire ctx_bind_ok;
  input wire [MCH_TIME_W-1:0] ctx_bind_timing;
  input wire [MCH_FRAC_W-1:0] ctx_bind_frac;
  input wire [MCH_PEAK_W-1:0] ctx_bind_peak;
  input wire [MCH_FLAGS_W-1:0] ctx_bind_flags;
  input wire [MCH_CTXP_NUM*MCH_CTX_W-1:0] ctx_rd_id;
  output wire [MCH_CTXP_NUM*MCH_CTX_REC_W-1:0] ctx_rd_rec;
  output wire [MCH_CTX_NUM*MCH_CTX_REC_W-1:0] ctx_all;

  localparam integer BIND_DATA_W = MCH_BIND_VALID_BIT - MCH_CTX_BIND_LSB;

  reg [MCH_DESC_W-1:0] desc_q[0:MCH_CTX_NUM-1];
  reg [MCH_SHD_W-1:0] shd_q[0:MCH_CTX_NUM-1];
  reg [BIND_DATA_W-1:0] bind_q[0:MCH_CTX_NUM-1];
  reg [MCH_CTX_NUM-1:0] bind_ok_q;
  reg [MCH_CTX_REC_W-1:0] rd_rec_q[0:MCH_CTXP_NUM-1];

  integer k;

  // descriptor, shadow copy and binding data
  always @(posedge clk) begin
    for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
      if (ctx_cap_valid & (ctx_cap_slot == k[MCH_CTX_W-1:0])) begin
        desc_q[k] <= ctx_cap_desc;
        shd_q[k]  <= ctx_cap_shd;
        bind_q[k] <= {BIND_DATA_W{1'b0}};
      end else if (ctx_bind_valid & (ctx_bind_slot == k[MCH_CTX_W-1:0])) begin
        bind_q[k] <= {ctx_bind_flags, ctx_bind_peak, ctx_bind_frac, ctx_bind_timing};
      end
    end
  end

  // binding valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_ok_q <= {MCH_CTX_NUM{1'b0}};
    end else begin
      for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
        if (ctx_cap_valid & (ctx_cap_slot == k[MCH_CTX_W-1:0])) begin
          bind_ok_q[k] <= 1'b0;
        end else if (ctx_bind_valid & (ctx_bind_slot == k[MCH_CTX_W-1:0])) begin
          bind_ok_q[k] <= ctx_bind_ok;
        end
      end
    end
  end

  // whole records
  wire [MCH_CTX_REC_W-1:0] rec_full[0:MCH_CTX_NUM-1];

  genvar g;
  generate
    for (g = 0; g < MCH_CTX_NUM; g = g + 1) begin : g_rec
      assign rec_full[g] = {bind_ok_q[g], bind_q[g], shd_q[g], desc_q[g]};
      assign ctx_all[g*MCH_CTX_REC_W+:MCH_CTX_REC_W] = rec_full[g];
    end
  endgenerate

  // read ports
  genvar p;
  generate
    for (p = 0; p < MCH_CTXP_NUM; p = p + 1) begin : g_port
      always @(posedge clk) begin
        rd_rec_q[p] <= rec_full[ctx_rd_id[p*MCH_CTX_W+:MCH_CTX_W]];
      end
      assign ctx_rd_rec[p*MCH_CTX_REC_W+:MCH_CTX_REC_W] = rd_rec_q[p];
    end
  endgenerate

endmodule
