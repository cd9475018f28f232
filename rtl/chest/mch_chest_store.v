// Channel store: 24 blocks of 128 words (512 bins) per chain, written by the channel pass and
// read and written back by the output pass, which always serve different blocks. Each block
// has its own request register, so no decode sits between a flop and the RAM pins, and the
// read data of the block last read is selected onto one output.
module mch_chest_store (
    clk,
    rst_n,
    store_pass_en,
    store_pass_blk,
    store_pass_addr,
    store_pass_wdata,
    store_outp_en,
    store_outp_we,
    store_outp_blk,
    store_outp_addr,
    store_outp_wdata,
    store_rdata
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  input wire clk;
  input wire rst_n;
  input wire store_pass_en;
  input wire [MCH_CHEST_BLK_W-1:0] store_pass_blk;
  input wire [MCH_CHEST_BLK_AW-1:0] store_pass_addr;
  input wire [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] store_pass_wdata;
  input wire store_outp_en;
  input wire store_outp_we;
  input wire [MCH_CHEST_BLK_W-1:0] store_outp_blk;
  input wire [MCH_CHEST_BLK_AW-1:0] store_outp_addr;
  input wire [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] store_outp_wdata;
  output wire [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] store_rdata;

  // the read select spans a power of two, and the entries past the last block read zero
  wire [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] h_rdata[0:(1<<MCH_CHEST_BLK_W)-1];
  reg [MCH_CHEST_BLK_W-1:0] rd_blk_q[0:2];

  // The wrapper holds its read data until the next read, so the block select
  // follows reads only and lags them by the request register and the read latency.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_blk_q[0] <= {MCH_CHEST_BLK_W{1'b0}};
      rd_blk_q[1] <= {MCH_CHEST_BLK_W{1'b0}};
      rd_blk_q[2] <= {MCH_CHEST_BLK_W{1'b0}};
    end else begin
      rd_blk_q[0] <= (store_outp_en & ~store_outp_we) ? store_outp_blk : rd_blk_q[0];
      rd_blk_q[1] <= rd_blk_q[0];
      rd_blk_q[2] <= rd_blk_q[1];
    end
  end

  assign store_rdata = h_rdata[rd_blk_q[2]];

  // write data of both passes, registered beside the requests
  reg [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] pass_wdata_q;
  reg [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] outp_wdata_q;

  always @(posedge clk) begin
    pass_wdata_q <= store_pass_wdata;
    outp_wdata_q <= store_outp_wdata;
  end

  // Each block's RAMs see only their own request register and a data select. The
  // RAMs are spread over the die, so no decode may sit between a flop and their pins.
  genvar bk;
  genvar ch;
  generate
    for (bk = 0; bk < MCH_CHEST_BLOCKS; bk = bk + 1) begin : g_block
      wire pass_hits = store_pass_en & (store_pass_blk == bk);
      wire outp_hits = store_outp_en & (store_outp_blk == bk);
      reg req_en_q;
      reg req_we_q;
      reg req_pass_q;
      reg [MCH_CHEST_BLK_AW-1:0] req_addr_q;
      wire [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] blk_wdata = req_pass_q ? pass_wdata_q : outp_wdata_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_en_q   <= 1'b0;
          req_we_q   <= 1'b0;
          req_pass_q <= 1'b0;
        end else begin
          req_en_q   <= pass_hits | outp_hits;
          req_we_q   <= pass_hits | store_outp_we;
          req_pass_q <= pass_hits;
        end
      end

      always @(posedge clk) begin
        req_addr_q <= pass_hits ? store_pass_addr : store_outp_addr;
      end

      for (ch = 0; ch < MCH_CHAINS; ch = ch + 1) begin : g_chain
        mch_ram_sp #(
            .DEPTH(MCH_CHEST_BLK_DEPTH),
            .WIDTH(MCH_CHEST_WORD_W),
            .AW(MCH_CHEST_BLK_AW)
        ) u_hstore (
            .clk(clk),
            .ram_en(req_en_q),
            .ram_we(req_we_q),
            .ram_addr(req_addr_q),
            .ram_wdata(blk_wdata[ch*MCH_CHEST_WORD_W+:MCH_CHEST_WORD_W]),
            .ram_rdata(h_rdata[bk][ch*MCH_CHEST_WORD_W+:MCH_CHEST_WORD_W])
        );
      end
    end
    for (bk = MCH_CHEST_BLOCKS; bk < (1 << MCH_CHEST_BLK_W); bk = bk + 1) begin : g_no_block
      assign h_rdata[bk] = {(MCH_CHAINS * MCH_CHEST_WORD_W) {1'b0}};
    end
  endgenerate

endmodule
