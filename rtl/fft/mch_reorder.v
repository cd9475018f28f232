// Reorder buffer: data symbols wait here from the FFT until tracking and the channel
// estimator are done with them. The store is a ring of small single-port blocks, and a symbol
// takes as many consecutive blocks as its size needs, so the writer, tracking's pilot walk and
// the natural-order output pass always work on different blocks. The walk reads single bins on
// request; the output pass starts on an estimate credit from tracking and reads bin k from
// address (k + 4g) mod N. A bad window takes a record but no block and leaves as one beat.
module mch_reorder (
    clk,
    rst_n,
    reo_in_take,
    reo_in_ready,
    reo_in_data,
    reo_in_bin,
    reo_in_first,
    reo_in_last,
    reo_in_tag,
    reo_g_valid,
    reo_g_ctx,
    reo_g,
    reo_head_valid,
    reo_head_tag,
    reo_walk_valid,
    reo_walk_bin,
    reo_walk_pop,
    reo_walk_data,
    reo_credit,
    reo_out_valid,
    reo_out_ready,
    reo_out_data,
    reo_out_bin,
    reo_out_first,
    reo_out_last,
    reo_out_tag
);

  `include "mch_all.vh"
  `include "mch_slot.vh"
  `include "mch_fft.vh"

  localparam integer DATA_W = MCH_CHAINS * MCH_CPLX_W;
  localparam integer ENTRY_W = DATA_W + MCH_BIN_W + 2 + MCH_TAG_W;
  localparam [MCH_NLOG2_W-1:0] NLOG2_MIN = MCH_NLOG2_MIN[MCH_NLOG2_W-1:0];
  localparam [MCH_NLOG2_W-1:0] NLOG2_MAX = MCH_NLOG2_MAX[MCH_NLOG2_W-1:0];
  localparam integer BLOCK_AW = MCH_NLOG2_MIN;
  localparam integer SPAN_W = MCH_NLOG2_MAX - MCH_NLOG2_MIN;
  localparam integer BLOCKS = MCH_REO_BANKS << SPAN_W;
  localparam integer BLOCK_W = $clog2(BLOCKS);
  localparam integer REC_AW = BLOCK_W;
  localparam integer RECS = 1 << REC_AW;
  localparam integer COUNT_W = BLOCK_W + 1;
  localparam [COUNT_W-1:0] BLOCK_COUNT = BLOCKS[COUNT_W-1:0];
  localparam [MCH_REO_FIFO_AW:0] FIFO_DEPTH = MCH_REO_FIFO_DEPTH[MCH_REO_FIFO_AW:0];
  localparam integer PIPE = MCH_RAM_LAT + 2;

  input wire clk;
  input wire rst_n;
  input wire reo_in_take;
  output wire reo_in_ready;
  input wire [DATA_W-1:0] reo_in_data;
  input wire [MCH_BIN_W-1:0] reo_in_bin;
  input wire reo_in_first;
  input wire reo_in_last;
  input wire [MCH_TAG_W-1:0] reo_in_tag;
  input wire reo_g_valid;
  input wire [MCH_CTX_W-1:0] reo_g_ctx;
  input wire [MCH_G_W-1:0] reo_g;
  output wire reo_head_valid;
  output wire [MCH_TAG_W-1:0] reo_head_tag;
  input wire reo_walk_valid;
  input wire [MCH_BIN_W-1:0] reo_walk_bin;
  input wire reo_walk_pop;
  output wire [DATA_W-1:0] reo_walk_data;
  input wire reo_credit;
  output wire reo_out_valid;
  input wire reo_out_ready;
  output wire [DATA_W-1:0] reo_out_data;
  output wire [MCH_BIN_W-1:0] reo_out_bin;
  output wire reo_out_first;
  output wire reo_out_last;
  output wire [MCH_TAG_W-1:0] reo_out_tag;

  function [MCH_NLOG2_W-1:0] clamp_nlog2;
    input [MCH_NLOG2_W-1:0] nlog2;
    begin
      if (nlog2 < NLOG2_MIN) begin
        clamp_nlog2 = NLOG2_MIN;
      end else if (nlog2 > NLOG2_MAX) begin
        clamp_nlog2 = NLOG2_MAX;
      end else begin
        clamp_nlog2 = nlog2;
      end
    end
  endfunction

  function [MCH_BIN_W-1:0] bin_mask;
    input [MCH_NLOG2_W-1:0] nlog2;
    begin
      bin_mask = ~({MCH_BIN_W{1'b1}} << clamp_nlog2(nlog2));
    end
  endfunction

  function [COUNT_W-1:0] block_span;
    input [MCH_NLOG2_W-1:0] nlog2;
    begin
      block_span = {{(COUNT_W - 1) {1'b0}}, 1'b1} << (clamp_nlog2(nlog2) - NLOG2_MIN);
    end
  endfunction

  // block number modulo the ring size
  function [BLOCK_W-1:0] ring_add;
    input [BLOCK_W-1:0] base;
    input [COUNT_W-1:0] step;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, base} + {1'b0, step};
      if (sum >= {1'b0, BLOCK_COUNT}) begin
        sum = sum - {1'b0, BLOCK_COUNT};
      end
      ring_add = sum[BLOCK_W-1:0];
    end
  endfunction

  function [COUNT_W-1:0] bin_block;
    input [SPAN_W-1:0] upper;
    begin
      bin_block = {{(COUNT_W - SPAN_W) {1'b0}}, upper};
    end
  endfunction

  function [MCH_BIN_W-1:0] g_offset;
    input [MCH_G_W-1:0] g;
    begin
      g_offset = {{(MCH_BIN_W - MCH_G_W - 2) {g[MCH_G_W-1]}}, g, 2'b00};
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // symbol records: tag and first block; written, walked and output strictly in order
  reg [MCH_TAG_W-1:0] rec_tag_q[0:RECS-1];
  reg [BLOCK_W-1:0] rec_base_q[0:RECS-1];
  reg [REC_AW:0] wr_rec_q;
  reg [REC_AW:0] done_rec_q;
  reg [REC_AW:0] walk_rec_q;
  reg [REC_AW:0] out_rec_q;
  reg [REC_AW:0] free_rec_q;

  // block ring
  reg [BLOCK_W-1:0] alloc_q;
  reg [COUNT_W-1:0] free_blocks_q;

  // per-context g
  reg [MCH_G_W-1:0] g_table_q[0:MCH_CTX_NUM-1];

  always @(posedge clk) begin
    if (reo_g_valid) begin
      g_table_q[reo_g_ctx] <= reo_g;
    end
  end

  // ---------------------------------------------------------------------------------------
  // write side
  wire in_is_data;
  wire in_bad;
  wire [COUNT_W-1:0] in_span;
  wire [REC_AW:0] rec_used;
  wire wr_take;
  wire wr_open;
  wire wr_grab;
  wire [BLOCK_W-1:0] beat_base;
  reg [BLOCK_W-1:0] cur_base_q;
  reg wr_store_q;
  reg wr_end_q;
  reg [BLOCK_W-1:0] wr_block_q;
  reg [BLOCK_AW-1:0] wr_word_q;
  reg [DATA_W-1:0] wr_data_q;
  wire out_done;
  wire out_free_blocks;
  reg [COUNT_W-1:0] c_span_q;

  assign in_is_data = (reo_in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA);
  assign in_bad = reo_in_tag[MCH_TAG_BAD_BIT];
  assign in_span = block_span(reo_in_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W]);
  assign rec_used = wr_rec_q - free_rec_q;
  assign reo_in_ready = rst_n & (~(in_is_data & reo_in_first) |
      ((rec_used != RECS[REC_AW:0]) & (in_bad | (free_blocks_q >= in_span))));
  assign wr_take = reo_in_take & in_is_data;
  assign wr_open = wr_take & reo_in_first;
  assign wr_grab = wr_open & ~in_bad;
  assign beat_base = reo_in_first ? alloc_q : cur_base_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_rec_q <= {(REC_AW + 1) {1'b0}};
      done_rec_q <= {(REC_AW + 1) {1'b0}};
      alloc_q <= {BLOCK_W{1'b0}};
      free_blocks_q <= BLOCK_COUNT;
      wr_store_q <= 1'b0;
      wr_end_q <= 1'b0;
    end else begin
      wr_store_q <= wr_take & ~in_bad;
      wr_end_q   <= wr_take & reo_in_last;
      if (wr_open) begin
        wr_rec_q <= wr_rec_q + 1'b1;
      end
      if (wr_end_q) begin
        done_rec_q <= done_rec_q + 1'b1;
      end
      if (wr_grab) begin
        alloc_q <= ring_add(alloc_q, in_span);
      end
      free_blocks_q <= free_blocks_q - (wr_grab ? in_span : {COUNT_W{1'b0}}) +
          (out_free_blocks ? c_span_q : {COUNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (wr_open) begin
      rec_tag_q[wr_rec_q[REC_AW-1:0]] <= reo_in_tag;
      rec_base_q[wr_rec_q[REC_AW-1:0]] <= alloc_q;
      cur_base_q <= alloc_q;
    end
    if (wr_take) begin
      wr_block_q <= ring_add(beat_base, bin_block(reo_in_bin[BLOCK_AW+:SPAN_W]));
      wr_word_q  <= reo_in_bin[BLOCK_AW-1:0];
      wr_data_q  <= reo_in_data;
    end
  end

  // ---------------------------------------------------------------------------------------
  // pilot walk: the oldest complete record that tracking has not popped
  reg head_valid_q;
  reg [MCH_TAG_W-1:0] head_tag_q;
  reg [BLOCK_W-1:0] head_base_q;
  reg [MCH_BIN_W-1:0] head_mask_q;
  reg [MCH_BIN_W-1:0] head_offset_q;
  reg walk_en_s1;
  reg [BLOCK_W-1:0] walk_block_s1;
  reg [BLOCK_AW-1:0] walk_word_s1;
  reg [BLOCKS-1:0] walk_hot_s2;
  reg [BLOCKS-1:0] walk_hot_s3;
  reg [DATA_W-1:0] walk_data_s4;
  wire [MCH_BIN_W-1:0] walk_addr;
  wire [MCH_TAG_W-1:0] walk_rec_tag;

  assign walk_rec_tag = rec_tag_q[walk_rec_q[REC_AW-1:0]];
  assign walk_addr = (reo_walk_bin + head_offset_q) & head_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_rec_q   <= {(REC_AW + 1) {1'b0}};
      head_valid_q <= 1'b0;
      walk_en_s1   <= 1'b0;
    end else begin
      if (reo_walk_pop) begin
        walk_rec_q <= walk_rec_q + 1'b1;
      end
      head_valid_q <= ~reo_walk_pop & (walk_rec_q != done_rec_q);
      walk_en_s1   <= reo_walk_valid;
    end
  end

  always @(posedge clk) begin
    head_tag_q <= walk_rec_tag;
    head_base_q <= rec_base_q[walk_rec_q[REC_AW-1:0]];
    head_mask_q <= bin_mask(walk_rec_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W]);
    head_offset_q <= g_offset(g_table_q[mch_slot_of(walk_rec_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W])]);
    walk_block_s1 <= ring_add(head_base_q, bin_block(walk_addr[BLOCK_AW+:SPAN_W]));
    walk_word_s1 <= walk_addr[BLOCK_AW-1:0];
    walk_hot_s2 <= walk_en_s1 ? ({{(BLOCKS - 1) {1'b0}}, 1'b1} << walk_block_s1) : {BLOCKS{1'b0}};
    walk_hot_s3 <= walk_hot_s2;
  end

  assign reo_head_valid = head_valid_q;
  assign reo_head_tag   = head_tag_q;
  assign reo_walk_data  = walk_data_s4;

  // ---------------------------------------------------------------------------------------
  // output pass: the next record waits in the head register, the current one is read out
  reg [MCH_REO_CREDIT_W-1:0] credit_q;
  reg next_valid_q;
  reg [MCH_TAG_W-1:0] next_tag_q;
  reg [BLOCK_W-1:0] next_base_q;
  reg [MCH_BIN_W-1:0] next_mask_q;
  reg [MCH_BIN_W-1:0] next_offset_q;
  reg [COUNT_W-1:0] next_span_q;
  reg c_active_q;
  reg c_bad_q;
  reg [MCH_BIN_W-1:0] c_count_q;
  reg [MCH_BIN_W-1:0] c_mask_q;
  reg [MCH_BIN_W-1:0] c_offset_q;
  reg [BLOCK_W-1:0] c_base_q;
  reg [MCH_TAG_W-1:0] c_tag_q;
  wire [MCH_TAG_W-1:0] out_rec_tag;
  wire next_load;
  wire next_bad;
  wire next_go;
  wire out_issue;
  wire out_start;
  wire fifo_room;
  wire [MCH_BIN_W-1:0] out_addr;

  assign out_rec_tag = rec_tag_q[out_rec_q[REC_AW-1:0]];
  assign next_load = ~next_valid_q & (out_rec_q != walk_rec_q);
  assign next_bad = next_tag_q[MCH_TAG_BAD_BIT];
  assign next_go = next_valid_q & (next_bad | (credit_q != {MCH_REO_CREDIT_W{1'b0}}));
  assign out_issue = c_active_q & fifo_room;
  assign out_done = out_issue & (c_bad_q | (c_count_q == c_mask_q));
  assign out_free_blocks = out_done & ~c_bad_q;
  assign out_start = next_go & (~c_active_q | out_done);
  assign out_addr = (c_count_q + c_offset_q) & c_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_rec_q <= {(REC_AW + 1) {1'b0}};
      free_rec_q <= {(REC_AW + 1) {1'b0}};
      credit_q <= {MCH_REO_CREDIT_W{1'b0}};
      next_valid_q <= 1'b0;
      c_active_q <= 1'b0;
      c_bad_q <= 1'b0;
      c_count_q <= {MCH_BIN_W{1'b0}};
      c_mask_q <= {MCH_BIN_W{1'b0}};
    end else begin
      credit_q <= credit_q + {{(MCH_REO_CREDIT_W - 1) {1'b0}}, reo_credit} -
          {{(MCH_REO_CREDIT_W - 1) {1'b0}}, out_start & ~next_bad};
      if (next_load) begin
        next_valid_q <= 1'b1;
        out_rec_q <= out_rec_q + 1'b1;
      end else if (out_start) begin
        next_valid_q <= 1'b0;
      end
      if (out_done) begin
        free_rec_q <= free_rec_q + 1'b1;
      end
      if (out_start) begin
        c_active_q <= 1'b1;
        c_bad_q <= next_bad;
        c_count_q <= {MCH_BIN_W{1'b0}};
        c_mask_q <= next_mask_q;
      end else if (out_issue) begin
        c_count_q <= c_count_q + 1'b1;
        if (out_done) begin
          c_active_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (next_load) begin
      next_tag_q <= out_rec_tag;
      next_base_q <= rec_base_q[out_rec_q[REC_AW-1:0]];
      next_mask_q <= bin_mask(out_rec_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W]);
      next_offset_q <= g_offset(g_table_q[mch_slot_of(out_rec_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W])]);
      next_span_q <= block_span(out_rec_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W]);
    end
    if (out_start) begin
      c_offset_q <= next_offset_q;
      c_base_q <= next_base_q;
      c_span_q <= next_span_q;
      c_tag_q <= next_bad ? (next_tag_q | ({{(MCH_TAG_W - 1) {1'b0}}, 1'b1} << MCH_TAG_LAST_BIT)) :
          next_tag_q;
    end
  end

  // read pipeline of the output pass: address, two cycles of RAM, block select
  reg [PIPE-1:1] out_valid_s;
  reg [PIPE-1:1] out_bad_s;
  reg [PIPE-1:1] out_first_s;
  reg [PIPE-1:1] out_last_s;
  reg [MCH_BIN_W-1:0] out_bin_s[1:PIPE-1];
  reg [MCH_TAG_W-1:0] out_tag_s[1:PIPE-1];
  reg out_en_s1;
  reg [BLOCK_W-1:0] out_block_s1;
  reg [BLOCK_AW-1:0] out_word_s1;
  reg [BLOCKS-1:0] out_hot_s2;
  reg [BLOCKS-1:0] out_hot_s3;
  reg [DATA_W-1:0] out_data_s4;
  reg out_push_s4;
  reg out_first_s4;
  reg out_last_s4;
  reg [MCH_BIN_W-1:0] out_bin_s4;
  reg [MCH_TAG_W-1:0] out_tag_s4;
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s <= {(PIPE - 1) {1'b0}};
      out_en_s1   <= 1'b0;
      out_push_s4 <= 1'b0;
    end else begin
      out_valid_s <= {out_valid_s[PIPE-2:1], out_issue};
      out_en_s1   <= out_issue & ~c_bad_q;
      out_push_s4 <= out_valid_s[PIPE-1];
    end
  end

  always @(posedge clk) begin
    out_bad_s <= {out_bad_s[PIPE-2:1], c_bad_q};
    out_first_s <= {out_first_s[PIPE-2:1], c_count_q == {MCH_BIN_W{1'b0}}};
    out_last_s <= {out_last_s[PIPE-2:1], c_bad_q | (c_count_q == c_mask_q)};
    out_bin_s[1] <= c_bad_q ? {MCH_BIN_W{1'b0}} : c_count_q;
    out_tag_s[1] <= c_tag_q;
    for (i = 2; i < PIPE; i = i + 1) begin
      out_bin_s[i] <= out_bin_s[i-1];
      out_tag_s[i] <= out_tag_s[i-1];
    end
    out_block_s1 <= ring_add(c_base_q, bin_block(out_addr[BLOCK_AW+:SPAN_W]));
    out_word_s1  <= out_addr[BLOCK_AW-1:0];
    out_hot_s2   <= out_en_s1 ? ({{(BLOCKS - 1) {1'b0}}, 1'b1} << out_block_s1) : {BLOCKS{1'b0}};
    out_hot_s3   <= out_hot_s2;
    out_first_s4 <= out_first_s[PIPE-1];
    out_last_s4  <= out_last_s[PIPE-1];
    out_bin_s4   <= out_bin_s[PIPE-1];
    out_tag_s4   <= out_tag_s[PIPE-1];
  end

  // ---------------------------------------------------------------------------------------
  // blocks: the three engines never address the same block in one cycle
  wire [DATA_W-1:0] block_rdata[0:BLOCKS-1];
  reg [DATA_W-1:0] walk_word;
  reg [DATA_W-1:0] out_word;
  integer r;

  genvar b;
  generate
    for (b = 0; b < BLOCKS; b = b + 1) begin : g_block
      wire write_here;
      wire walk_here;
      wire out_here;

      assign write_here = wr_store_q & (wr_block_q == b);
      assign walk_here  = walk_en_s1 & (walk_block_s1 == b);
      assign out_here   = out_en_s1 & (out_block_s1 == b);

      mch_ram_sp #(
          .DEPTH(1 << BLOCK_AW),
          .WIDTH(DATA_W),
          .AW(BLOCK_AW)
      ) u_ram (
          .clk(clk),
          .ram_en(write_here | walk_here | out_here),
          .ram_we(write_here),
          .ram_addr(write_here ? wr_word_q : (walk_here ? walk_word_s1 : out_word_s1)),
          .ram_wdata(wr_data_q),
          .ram_rdata(block_rdata[b])
      );
    end
  endgenerate

  always @(*) begin
    walk_word = {DATA_W{1'b0}};
    out_word  = {DATA_W{1'b0}};
    for (r = 0; r < BLOCKS; r = r + 1) begin
      walk_word = walk_word | (block_rdata[r] & {DATA_W{walk_hot_s3[r]}});
      out_word  = out_word | (block_rdata[r] & {DATA_W{out_hot_s3[r]}});
    end
  end

  always @(posedge clk) begin
    walk_data_s4 <= walk_word;
    out_data_s4  <= out_bad_s[PIPE-1] ? {DATA_W{1'b0}} : out_word;
  end

  // ---------------------------------------------------------------------------------------
  // output FIFO; a read is issued only when the FIFO has room for everything in flight
  reg [ENTRY_W-1:0] fifo_mem[0:MCH_REO_FIFO_DEPTH-1];
  reg [MCH_REO_FIFO_AW:0] fifo_wr_q;
  reg [MCH_REO_FIFO_AW:0] fifo_rd_q;
  reg [MCH_REO_FIFO_AW:0] fifo_used_q;
  wire fifo_pop;
  wire [ENTRY_W-1:0] fifo_head;

  assign fifo_pop  = reo_out_valid & reo_out_ready;
  assign fifo_room = (fifo_used_q != FIFO_DEPTH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q   <= {(MCH_REO_FIFO_AW + 1) {1'b0}};
      fifo_rd_q   <= {(MCH_REO_FIFO_AW + 1) {1'b0}};
      fifo_used_q <= {(MCH_REO_FIFO_AW + 1) {1'b0}};
    end else begin
      if (out_push_s4) begin
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
      if (out_issue && !fifo_pop) begin
        fifo_used_q <= fifo_used_q + 1'b1;
      end else if (!out_issue && fifo_pop) begin
        fifo_used_q <= fifo_used_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (out_push_s4) begin
      fifo_mem[fifo_wr_q[MCH_REO_FIFO_AW-1:0]] <= {
        out_tag_s4, out_last_s4, out_first_s4, out_bin_s4, out_data_s4
      };
    end
  end

  assign fifo_head = fifo_mem[fifo_rd_q[MCH_REO_FIFO_AW-1:0]];
  assign reo_out_valid = (fifo_wr_q != fifo_rd_q);
  assign reo_out_data = fifo_head[0+:DATA_W];
  assign reo_out_bin = fifo_head[DATA_W+:MCH_BIN_W];
  assign reo_out_first = fifo_head[DATA_W+MCH_BIN_W];
  assign reo_out_last = fifo_head[DATA_W+MCH_BIN_W+1];
  assign reo_out_tag = fifo_head[DATA_W+MCH_BIN_W+2+:MCH_TAG_W];

endmodule
