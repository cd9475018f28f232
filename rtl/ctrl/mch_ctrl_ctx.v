// Record store of the burst controller: the records of all slots in two single-port RAMs, one
// read port shared by the readers through a round-robin arbiter, and the few per-slot fields that
// the controller needs for every slot at once. The granted slot is registered as the RAMs' address
// and read in the next cycle, so the record leaves the RAMs' output registers MCH_REC_LAT cycles
// after the grant. Writes are registered the same way and take the RAMs' only port, so no request
// is granted in a capture cycle or in any decision cycle.
module mch_ctrl_ctx (
    clk,
    rst_n,
    ctx_cap_valid,
    ctx_cap_slot,
    ctx_cap_desc,
    ctx_cap_shd,
    ctx_dec_valid,
    ctx_bind_valid,
    ctx_bind_slot,
    ctx_bind_ok,
    ctx_bind_timing,
    ctx_bind_frac,
    ctx_bind_peak,
    ctx_bind_flags,
    ctx_rd_req,
    ctx_rd_ctx,
    ctx_rd_grant,
    ctx_rd_valid,
    ctx_rd_data,
    ctx_tset,
    ctx_chains,
    ctx_bound
);

  `include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire ctx_cap_valid;
  input wire [MCH_CTX_W-1:0] ctx_cap_slot;
  input wire [MCH_DESC_W-1:0] ctx_cap_desc;
  input wire [MCH_SHD_W-1:0] ctx_cap_shd;
  input wire ctx_dec_valid;
  input wire ctx_bind_valid;
  input wire [MCH_CTX_W-1:0] ctx_bind_slot;
  input wire ctx_bind_ok;
  input wire [MCH_TIME_W-1:0] ctx_bind_timing;
  input wire [MCH_FRAC_W-1:0] ctx_bind_frac;
  input wire [MCH_PEAK_W-1:0] ctx_bind_peak;
  input wire [MCH_FLAGS_W-1:0] ctx_bind_flags;
  input wire [MCH_RECP_NUM-1:0] ctx_rd_req;
  input wire [MCH_RECP_NUM*MCH_CTX_W-1:0] ctx_rd_ctx;
  output reg [MCH_RECP_NUM-1:0] ctx_rd_grant;
  output wire [MCH_RECP_NUM-1:0] ctx_rd_valid;
  output wire [MCH_CTX_REC_W-1:0] ctx_rd_data;
  output wire [MCH_CTX_NUM-1:0] ctx_tset;
  output wire [MCH_CTX_NUM*MCH_CHAINS-1:0] ctx_chains;
  output wire [MCH_CTX_NUM-1:0] ctx_bound;

  localparam integer BIND_USED_W = MCH_CTX_REC_W - MCH_CTX_BIND_LSB;
  localparam integer RamAw = MCH_CTX_W;
  localparam integer LastReader = MCH_RECP_NUM - 1;
  localparam [MCH_RECP_W-1:0] LAST_READER = LastReader[MCH_RECP_W-1:0];

  integer k;
  integer step;
  integer reader;

  // arbiter
  reg [MCH_RECP_W-1:0] pointer_q;
  reg [MCH_RECP_W-1:0] grant_idx;
  reg grant_any;

  wire write_now = ctx_cap_valid | ctx_dec_valid;

  // requests and slots by reader code, zero past the last reader
  localparam integer ReaderCodes = 1 << MCH_RECP_W;
  localparam integer PadReaders = ReaderCodes - MCH_RECP_NUM;

  wire [ReaderCodes-1:0] req_of_reader = {{PadReaders{1'b0}}, ctx_rd_req};
  wire [ReaderCodes*MCH_CTX_W-1:0] ctx_of_reader = {{(PadReaders * MCH_CTX_W) {1'b0}}, ctx_rd_ctx};

  always @(*) begin
    ctx_rd_grant = {MCH_RECP_NUM{1'b0}};
    grant_idx = {MCH_RECP_W{1'b0}};
    grant_any = 1'b0;
    for (step = 0; step < MCH_RECP_NUM; step = step + 1) begin
      reader = {{(32 - MCH_RECP_W) {1'b0}}, pointer_q} + step;
      if (reader >= MCH_RECP_NUM) begin
        reader = reader - MCH_RECP_NUM;
      end
      if (!grant_any && req_of_reader[reader[MCH_RECP_W-1:0]] && !write_now) begin
        ctx_rd_grant[reader] = 1'b1;
        grant_idx = reader[MCH_RECP_W-1:0];
        grant_any = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= {MCH_RECP_W{1'b0}};
    end else if (grant_any) begin
      pointer_q <= (grant_idx == LAST_READER) ? {MCH_RECP_W{1'b0}} : grant_idx + 1'b1;
    end
  end

  wire [MCH_CTX_W-1:0] grant_slot = ctx_of_reader[grant_idx*MCH_CTX_W+:MCH_CTX_W];

  // RAM accesses, one cycle after their grant, capture or decision
  reg read_s1;
  reg [MCH_CTX_W-1:0] read_slot_s1;
  reg desc_write_s1;
  reg bind_write_s1;
  reg [MCH_CTX_W-1:0] write_slot_s1;
  reg [MCH_REC_DESC_W-1:0] desc_word_s1;
  reg [BIND_USED_W-1:0] bind_word_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
      desc_write_s1 <= 1'b0;
      bind_write_s1 <= 1'b0;
    end else begin
      read_s1 <= grant_any;
      desc_write_s1 <= ctx_cap_valid;
      bind_write_s1 <= ctx_cap_valid | ctx_bind_valid;
    end
  end

  // The binding is cleared at the capture. A capture and a counted decision never meet, because a
  // decision counts only for an armed window and a capture only when no window is open.
  always @(posedge clk) begin
    read_slot_s1 <= grant_slot;
    if (ctx_cap_valid) begin
      write_slot_s1 <= ctx_cap_slot;
      desc_word_s1  <= {ctx_cap_shd, ctx_cap_desc};
      bind_word_s1  <= {BIND_USED_W{1'b0}};
    end else if (ctx_bind_valid) begin
      write_slot_s1 <= ctx_bind_slot;
      bind_word_s1  <= {ctx_bind_ok, ctx_bind_flags, ctx_bind_peak, ctx_bind_frac, ctx_bind_timing};
    end
  end

  // descriptor and shadow words
  wire [MCH_REC_DESC_W-1:0] desc_rdata;

  mch_ram_sp #(
      .DEPTH(MCH_CTX_NUM),
      .WIDTH(MCH_REC_DESC_W),
      .AW(RamAw)
  ) u_desc_ram (
      .clk(clk),
      .ram_en(desc_write_s1 | read_s1),
      .ram_we(desc_write_s1),
      .ram_addr(desc_write_s1 ? write_slot_s1 : read_slot_s1),
      .ram_wdata(desc_word_s1),
      .ram_rdata(desc_rdata)
  );

  // binding
  // The binding RAM's word is wider than the binding.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MCH_REC_BIND_W-1:0] bind_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  mch_ram_sp #(
      .DEPTH(MCH_CTX_NUM),
      .WIDTH(MCH_REC_BIND_W),
      .AW(RamAw)
  ) u_bind_ram (
      .clk(clk),
      .ram_en(bind_write_s1 | read_s1),
      .ram_we(bind_write_s1),
      .ram_addr(bind_write_s1 ? write_slot_s1 : read_slot_s1),
      .ram_wdata({{(MCH_REC_BIND_W - BIND_USED_W) {1'b0}}, bind_word_s1}),
      .ram_rdata(bind_rdata)
  );

  // response, from the RAMs' output registers
  reg [MCH_RECP_NUM-1:0] grant_s1;
  reg [MCH_RECP_NUM-1:0] grant_s2;
  reg [MCH_RECP_NUM-1:0] valid_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_s1 <= {MCH_RECP_NUM{1'b0}};
      grant_s2 <= {MCH_RECP_NUM{1'b0}};
      valid_s3 <= {MCH_RECP_NUM{1'b0}};
    end else begin
      grant_s1 <= ctx_rd_grant;
      grant_s2 <= grant_s1;
      valid_s3 <= grant_s2;
    end
  end

  assign ctx_rd_valid = valid_s3;
  assign ctx_rd_data  = {bind_rdata[BIND_USED_W-1:0], desc_rdata};

  // per-slot fields kept in flops
  reg [MCH_CTX_NUM-1:0] tset_q;
  reg [ MCH_CHAINS-1:0] chains_q[0:MCH_CTX_NUM-1];
  reg [MCH_CTX_NUM-1:0] bound_q;

  always @(posedge clk) begin
    for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
      if (ctx_cap_valid & (ctx_cap_slot == k[MCH_CTX_W-1:0])) begin
        tset_q[k]   <= ctx_cap_desc[MCH_DESC_TSET_BIT];
        chains_q[k] <= ctx_cap_desc[MCH_DESC_CHAINS_LSB+:MCH_CHAINS];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= {MCH_CTX_NUM{1'b0}};
    end else begin
      for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin
        if (ctx_cap_valid & (ctx_cap_slot == k[MCH_CTX_W-1:0])) begin
          bound_q[k] <= 1'b0;
        end else if (ctx_bind_valid & (ctx_bind_slot == k[MCH_CTX_W-1:0])) begin
          bound_q[k] <= ctx_bind_ok;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < MCH_CTX_NUM; g = g + 1) begin : g_slot
      assign ctx_chains[g*MCH_CHAINS+:MCH_CHAINS] = chains_q[g];
    end
  endgenerate

  assign ctx_tset  = tset_q;
  assign ctx_bound = bound_q;

endmodule
