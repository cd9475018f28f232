// Channel store: 24 blocks of 128 words (512 bins) per chain in six groups of four neighbouring
// blocks. Requests reach a block's macros through a root register and a register per group,
// and read data returns through a register per group and a root register, so no bus crosses
// the die in one cycle. A read decided in cycle t is on store_rdata from t + MCH_CHEST_STORE_LAT
// until the next read's word replaces it.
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
  output reg [MCH_CHAINS*MCH_CHEST_WORD_W-1:0] store_rdata;

  localparam integer WordW = MCH_CHAINS * MCH_CHEST_WORD_W;
  localparam integer GroupBlocks = MCH_CHEST_GROUP_BLOCKS;
  localparam integer InGroupW = MCH_CHEST_BLK_W - MCH_CHEST_GROUP_W;
  // root read select: from the root register (t + 1) to the group read register (t + 5)
  localparam integer RootDelay = MCH_CHEST_STORE_LAT - 2;

  // root request register
  reg root_pass_en_q;
  reg [MCH_CHEST_BLK_W-1:0] root_pass_blk_q;
  reg [MCH_CHEST_BLK_AW-1:0] root_pass_addr_q;
  reg [WordW-1:0] root_pass_wdata_q;
  reg root_outp_en_q;
  reg root_outp_we_q;
  reg [MCH_CHEST_BLK_W-1:0] root_outp_blk_q;
  reg [MCH_CHEST_BLK_AW-1:0] root_outp_addr_q;
  reg [WordW-1:0] root_outp_wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_pass_en_q <= 1'b0;
      root_outp_en_q <= 1'b0;
      root_outp_we_q <= 1'b0;
    end else begin
      root_pass_en_q <= store_pass_en;
      root_outp_en_q <= store_outp_en;
      root_outp_we_q <= store_outp_we;
    end
  end

  always @(posedge clk) begin
    root_pass_blk_q  <= store_pass_blk;
    root_pass_addr_q <= store_pass_addr;
    root_outp_blk_q  <= store_outp_blk;
    root_outp_addr_q <= store_outp_addr;
    if (store_pass_en) begin
      root_pass_wdata_q <= store_pass_wdata;
    end
    if (store_outp_en & store_outp_we) begin
      root_outp_wdata_q <= store_outp_wdata;
    end
  end

  // Root read select. It follows reads only, so the group it names is the one whose read
  // register holds the last word read.
  wire root_read = root_outp_en_q & ~root_outp_we_q;
  reg [RootDelay-1:0] rsel_valid_q;
  reg [MCH_CHEST_GROUP_W-1:0] rsel_group_q[0:RootDelay-1];
  integer st;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsel_valid_q <= {RootDelay{1'b0}};
      for (st = 0; st < RootDelay; st = st + 1) begin
        rsel_group_q[st] <= {MCH_CHEST_GROUP_W{1'b0}};
      end
    end else begin
      rsel_valid_q <= {rsel_valid_q[RootDelay-2:0], root_read};
      rsel_group_q[0] <= root_outp_blk_q[MCH_CHEST_BLK_W-1:InGroupW];
      for (st = 1; st < RootDelay; st = st + 1) begin
        rsel_group_q[st] <= rsel_group_q[st-1];
      end
    end
  end

  wire [WordW-1:0] group_rdata[0:(1<<MCH_CHEST_GROUP_W)-1];

  always @(posedge clk) begin
    if (rsel_valid_q[RootDelay-1]) begin
      store_rdata <= group_rdata[rsel_group_q[RootDelay-1]];
    end
  end

  // groups of four blocks
  genvar gr;
  genvar bk;
  generate
    for (gr = 0; gr < MCH_CHEST_GROUPS; gr = gr + 1) begin : g_group
      localparam integer GroupIndex = gr;
      localparam [MCH_CHEST_GROUP_W-1:0] GROUP = GroupIndex[MCH_CHEST_GROUP_W-1:0];
      wire pass_here = root_pass_en_q & (root_pass_blk_q[MCH_CHEST_BLK_W-1:InGroupW] == GROUP);
      wire outp_here = root_outp_en_q & (root_outp_blk_q[MCH_CHEST_BLK_W-1:InGroupW] == GROUP);

      // group request register, one copy of the write data per lane
      reg [WordW-1:0] pass_wdata_q;
      reg [WordW-1:0] outp_wdata_q;

      always @(posedge clk) begin
        if (pass_here) begin
          pass_wdata_q <= root_pass_wdata_q;
        end
        if (outp_here & root_outp_we_q) begin
          outp_wdata_q <= root_outp_wdata_q;
        end
      end

      // group read select: the block read, two cycles at the macros and the wrapper's register
      reg [2:0] gsel_valid_q;
      reg [InGroupW-1:0] gsel_block_q[0:2];
      wire [WordW-1:0] block_rdata[0:GroupBlocks-1];
      reg [WordW-1:0] rdata_q;
      integer gs;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gsel_valid_q <= 3'b000;
          for (gs = 0; gs < 3; gs = gs + 1) begin
            gsel_block_q[gs] <= {InGroupW{1'b0}};
          end
        end else begin
          gsel_valid_q <= {gsel_valid_q[1:0], outp_here & ~root_outp_we_q};
          gsel_block_q[0] <= root_outp_blk_q[InGroupW-1:0];
          gsel_block_q[1] <= gsel_block_q[0];
          gsel_block_q[2] <= gsel_block_q[1];
        end
      end

      always @(posedge clk) begin
        if (gsel_valid_q[2]) begin
          rdata_q <= block_rdata[gsel_block_q[2]];
        end
      end

      assign group_rdata[gr] = rdata_q;

      for (bk = 0; bk < GroupBlocks; bk = bk + 1) begin : g_block
        localparam integer BlockIndex = gr * GroupBlocks + bk;
        localparam [MCH_CHEST_BLK_W-1:0] BLOCK = BlockIndex[MCH_CHEST_BLK_W-1:0];
        wire pass_hits = root_pass_en_q & (root_pass_blk_q == BLOCK);
        wire outp_hits = root_outp_en_q & (root_outp_blk_q == BLOCK);
        reg req_en_q;
        reg req_we_q;
        reg req_pass_q;
        reg [MCH_CHEST_BLK_AW-1:0] req_addr_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            req_en_q   <= 1'b0;
            req_we_q   <= 1'b0;
            req_pass_q <= 1'b0;
          end else begin
            req_en_q   <= pass_hits | outp_hits;
            req_we_q   <= pass_hits | root_outp_we_q;
            req_pass_q <= pass_hits;
          end
        end

        always @(posedge clk) begin
          req_addr_q <= pass_hits ? root_pass_addr_q : root_outp_addr_q;
        end

        mch_ram_sp #(
            .DEPTH(MCH_CHEST_BLK_DEPTH),
            .WIDTH(WordW),
            .AW(MCH_CHEST_BLK_AW),
            .WIDE(1)
        ) u_hstore (
            .clk(clk),
            .ram_en(req_en_q),
            .ram_we(req_we_q),
            .ram_addr(req_addr_q),
            .ram_wdata(req_pass_q ? pass_wdata_q : outp_wdata_q),
            .ram_rdata(block_rdata[bk])
        );
      end
    end
    for (gr = MCH_CHEST_GROUPS; gr < (1 << MCH_CHEST_GROUP_W); gr = gr + 1) begin : g_no_group
      assign group_rdata[gr] = {WordW{1'b0}};
    end
  endgenerate

endmodule
