// Reorder buffer: data symbols go from the FFT's bit-reversed order to natural order.
// Three banks are written in rotation at each beat's natural bin and read out in the
// same rotation, output bin k from address (k + 4g) mod N. A burst's symbols are read
// only after its channel pass (go). A bad window is not stored and leaves as a single
// terminator beat in its place in the order.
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
    reo_go_valid,
    reo_go_ctx,
    reo_ctx_id,
    reo_ctx_rec,
    reo_out_valid,
    reo_out_ready,
    reo_out_data,
    reo_out_bin,
    reo_out_first,
    reo_out_last,
    reo_out_tag
);

  `include "mch_all.vh"
  `include "mch_fft.vh"

  localparam integer DATA_W = MCH_CHAINS * MCH_CPLX_W;
  localparam integer ENTRY_W = DATA_W + MCH_BIN_W + 2 + MCH_TAG_W;
  localparam [MCH_NLOG2_W-1:0] NLOG2_MIN = MCH_NLOG2_MIN[MCH_NLOG2_W-1:0];
  localparam [MCH_NLOG2_W-1:0] NLOG2_MAX = MCH_NLOG2_MAX[MCH_NLOG2_W-1:0];
  localparam integer LAST_BANK_INDEX = MCH_REO_BANKS - 1;
  localparam [MCH_REO_BANK_W-1:0] LAST_BANK = LAST_BANK_INDEX[MCH_REO_BANK_W-1:0];
  localparam [MCH_REO_FIFO_AW:0] FIFO_DEPTH = MCH_REO_FIFO_DEPTH[MCH_REO_FIFO_AW:0];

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
  input wire reo_go_valid;
  input wire [MCH_CTX_W-1:0] reo_go_ctx;
  output wire [MCH_CTX_W-1:0] reo_ctx_id;
  // The record is not needed: the size and the symbol flags come with the tag, and g
  // and the release come on their own strobes.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MCH_CTX_REC_W-1:0] reo_ctx_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire reo_out_valid;
  input wire reo_out_ready;
  output wire [DATA_W-1:0] reo_out_data;
  output wire [MCH_BIN_W-1:0] reo_out_bin;
  output wire reo_out_first;
  output wire reo_out_last;
  output wire [MCH_TAG_W-1:0] reo_out_tag;

  function [MCH_BIN_W-1:0] bin_mask;
    input [MCH_NLOG2_W-1:0] nlog2;
    reg [MCH_NLOG2_W-1:0] clamped;
    begin
      if (nlog2 < NLOG2_MIN) begin
        clamped = NLOG2_MIN;
      end else if (nlog2 > NLOG2_MAX) begin
        clamped = NLOG2_MAX;
      end else begin
        clamped = nlog2;
      end
      bin_mask = ~({MCH_BIN_W{1'b1}} << clamped);
    end
  endfunction

  function [MCH_REO_BANK_W-1:0] next_bank;
    input [MCH_REO_BANK_W-1:0] bank;
    begin
      next_bank = (bank == LAST_BANK) ? {MCH_REO_BANK_W{1'b0}} : bank + 1'b1;
    end
  endfunction

  // bank states and tags; the arrays are read through loops over the banks so that a
  // two-bit index never reads past the third entry
  reg [1:0] bank_state_q[0:MCH_REO_BANKS-1];
  reg [MCH_TAG_W-1:0] bank_tag_q[0:MCH_REO_BANKS-1];
  reg [MCH_REO_BANK_W-1:0] wr_bank_q;
  reg [MCH_REO_BANK_W-1:0] rd_bank_q;

  // per-context g and release
  reg [MCH_G_W-1:0] g_table_q[0:MCH_CTX_NUM-1];
  reg [MCH_CTX_NUM-1:0] go_q;

  reg wr_bank_free;
  reg head_full;
  reg [MCH_TAG_W-1:0] head_tag_sel;
  integer j;
  integer bank_index;

  always @(*) begin
    wr_bank_free = 1'b0;
    head_full = 1'b0;
    head_tag_sel = bank_tag_q[0];
    for (j = 0; j < MCH_REO_BANKS; j = j + 1) begin
      if (wr_bank_q == j[MCH_REO_BANK_W-1:0]) begin
        wr_bank_free = (bank_state_q[j] == MCH_REO_FREE);
      end
      if (rd_bank_q == j[MCH_REO_BANK_W-1:0]) begin
        head_full = (bank_state_q[j] == MCH_REO_FULL);
        head_tag_sel = bank_tag_q[j];
      end
    end
  end

  // write side
  wire in_is_data;
  wire in_bad;
  wire wr_take;
  wire wr_open;
  reg wr_store_q;
  reg wr_end_q;
  reg [MCH_REO_BANK_W-1:0] wr_slot_q;
  reg [MCH_BIN_W-1:0] wr_addr_q;
  reg [DATA_W-1:0] wr_data_q;

  assign in_is_data = (reo_in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA);
  assign in_bad = reo_in_tag[MCH_TAG_BAD_BIT];
  assign reo_in_ready = ~(in_is_data & reo_in_first) | wr_bank_free;
  assign wr_take = reo_in_take & in_is_data;
  assign wr_open = wr_take & reo_in_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_bank_q  <= {MCH_REO_BANK_W{1'b0}};
      wr_store_q <= 1'b0;
      wr_end_q   <= 1'b0;
      wr_slot_q  <= {MCH_REO_BANK_W{1'b0}};
    end else begin
      wr_store_q <= wr_take & ~in_bad;
      wr_end_q   <= wr_take & reo_in_last;
      if (wr_take) begin
        wr_slot_q <= wr_bank_q;
      end
      if (wr_take && reo_in_last) begin
        wr_bank_q <= next_bank(wr_bank_q);
      end
    end
  end

  always @(posedge clk) begin
    if (wr_take) begin
      wr_addr_q <= reo_in_bin;
      wr_data_q <= reo_in_data;
    end
  end

  // read side
  wire [MCH_TAG_W-1:0] head_tag;
  wire [MCH_CTX_W-1:0] head_ctx;
  wire head_bad;
  wire head_ready;
  wire rd_start;
  wire rd_issue;
  wire rd_done;
  wire fifo_room;
  reg rd_active_q;
  reg rd_bad_q;
  reg [MCH_BIN_W-1:0] rd_count_q;
  reg [MCH_BIN_W-1:0] rd_mask_q;
  reg [MCH_BIN_W-1:0] rd_offset_q;
  reg [MCH_TAG_W-1:0] rd_tag_q;
  wire [MCH_BIN_W-1:0] rd_addr;

  assign head_tag = head_tag_sel;
  assign head_ctx = head_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W];
  assign head_bad = head_tag[MCH_TAG_BAD_BIT];
  assign head_ready = head_full & (head_bad | go_q[head_ctx]);
  assign rd_start = ~rd_active_q & head_ready;
  assign rd_issue = rd_active_q & fifo_room;
  assign rd_done = rd_issue & (rd_bad_q | (rd_count_q == rd_mask_q));
  assign rd_addr = (rd_count_q + rd_offset_q) & rd_mask_q;
  assign reo_ctx_id = head_full ? head_ctx : {MCH_CTX_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= {MCH_REO_BANK_W{1'b0}};
      rd_active_q <= 1'b0;
      rd_bad_q <= 1'b0;
      rd_count_q <= {MCH_BIN_W{1'b0}};
      rd_mask_q <= {MCH_BIN_W{1'b0}};
      rd_offset_q <= {MCH_BIN_W{1'b0}};
    end else if (rd_start) begin
      rd_active_q <= 1'b1;
      rd_bad_q <= head_bad;
      rd_count_q <= {MCH_BIN_W{1'b0}};
      rd_mask_q <= bin_mask(head_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W]);
      rd_offset_q <= {
        {(MCH_BIN_W - MCH_G_W - 2) {g_table_q[head_ctx][MCH_G_W-1]}}, g_table_q[head_ctx], 2'b00
      };
    end else if (rd_issue) begin
      rd_count_q <= rd_count_q + 1'b1;
      if (rd_done) begin
        rd_active_q <= 1'b0;
        rd_bank_q   <= next_bank(rd_bank_q);
      end
    end
  end

  always @(posedge clk) begin
    if (rd_start) begin
      rd_tag_q <= head_tag;
    end
  end

  // bank state updates: open on the first take, FULL after the last write, FREE after
  // the last read issue
  genvar b;
  generate
    for (b = 0; b < MCH_REO_BANKS; b = b + 1) begin : g_state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_state_q[b] <= MCH_REO_FREE;
        end else if (wr_open && wr_bank_q == b) begin
          bank_state_q[b] <= MCH_REO_WRITING;
        end else if (wr_end_q && wr_slot_q == b) begin
          bank_state_q[b] <= MCH_REO_FULL;
        end else if (rd_done && rd_bank_q == b) begin
          bank_state_q[b] <= MCH_REO_FREE;
        end
      end

      always @(posedge clk) begin
        if (wr_open && wr_bank_q == b) begin
          bank_tag_q[b] <= reo_in_tag;
        end
      end
    end
  endgenerate

  // g table and release flags
  always @(posedge clk) begin
    if (reo_g_valid) begin
      g_table_q[reo_g_ctx] <= reo_g;
    end
  end

  genvar k;
  generate
    for (k = 0; k < MCH_CTX_NUM; k = k + 1) begin : g_release
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          go_q[k] <= 1'b0;
        end else if (reo_go_valid && reo_go_ctx == k) begin
          go_q[k] <= 1'b1;
        end else if (reo_g_valid && reo_g_ctx == k) begin
          go_q[k] <= 1'b0;
        end else if (rd_done && rd_tag_q[MCH_TAG_LAST_BIT] &&
                     rd_tag_q[MCH_TAG_CTX_LSB+:MCH_CTX_W] == k) begin
          go_q[k] <= 1'b0;
        end
      end
    end
  endgenerate

  // bank RAMs, one per chain and bank
  wire [DATA_W-1:0] bank_rdata[0:MCH_REO_BANKS-1];

  generate
    for (b = 0; b < MCH_REO_BANKS; b = b + 1) begin : g_bank
      wire bank_write;
      wire bank_read;
      genvar c;

      assign bank_write = wr_store_q & (wr_slot_q == b);
      assign bank_read  = rd_issue & ~rd_bad_q & (rd_bank_q == b);

      for (c = 0; c < MCH_CHAINS; c = c + 1) begin : g_chain
        mch_ram_sp #(
            .DEPTH(MCH_NMAX),
            .WIDTH(MCH_CPLX_W),
            .AW(MCH_BIN_W)
        ) u_ram (
            .clk(clk),
            .ram_en(bank_write | bank_read),
            .ram_we(bank_write),
            .ram_addr(bank_write ? wr_addr_q : rd_addr),
            .ram_wdata(wr_data_q[c*MCH_CPLX_W+:MCH_CPLX_W]),
            .ram_rdata(bank_rdata[b][c*MCH_CPLX_W+:MCH_CPLX_W])
        );
      end
    end
  endgenerate

  // read pipeline: two cycles in the RAM, one for the bank select
  reg [MCH_REO_RD_LAT-1:0] pipe_valid_q;
  reg [MCH_REO_RD_LAT-1:0] pipe_bad_q;
  reg [MCH_REO_RD_LAT-1:0] pipe_first_q;
  reg [MCH_REO_RD_LAT-1:0] pipe_last_q;
  reg [MCH_REO_BANK_W-1:0] pipe_bank_q[0:MCH_REO_RD_LAT-1];
  reg [MCH_BIN_W-1:0] pipe_bin_q[0:MCH_REO_RD_LAT-1];
  reg [MCH_TAG_W-1:0] pipe_tag_q[0:MCH_REO_RD_LAT-1];
  reg [DATA_W-1:0] sel_data_q;
  reg [DATA_W-1:0] read_word;

  always @(*) begin
    read_word = bank_rdata[0];
    for (bank_index = 1; bank_index < MCH_REO_BANKS; bank_index = bank_index + 1) begin
      if (pipe_bank_q[MCH_RAM_LAT-1] == bank_index[MCH_REO_BANK_W-1:0]) begin
        read_word = bank_rdata[bank_index];
      end
    end
  end
  wire [MCH_TAG_W-1:0] issue_tag;
  integer i;

  assign issue_tag = rd_bad_q ? (rd_tag_q | ({{(MCH_TAG_W - 1) {1'b0}}, 1'b1} << MCH_TAG_LAST_BIT))
                              : rd_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= {MCH_REO_RD_LAT{1'b0}};
    end else begin
      pipe_valid_q <= {pipe_valid_q[MCH_REO_RD_LAT-2:0], rd_issue};
    end
  end

  always @(posedge clk) begin
    pipe_bad_q <= {pipe_bad_q[MCH_REO_RD_LAT-2:0], rd_bad_q};
    pipe_first_q <= {pipe_first_q[MCH_REO_RD_LAT-2:0], rd_count_q == {MCH_BIN_W{1'b0}}};
    pipe_last_q <= {pipe_last_q[MCH_REO_RD_LAT-2:0], rd_bad_q | (rd_count_q == rd_mask_q)};
    pipe_bank_q[0] <= rd_bank_q;
    pipe_bin_q[0] <= rd_count_q;
    pipe_tag_q[0] <= issue_tag;
    for (i = 1; i < MCH_REO_RD_LAT; i = i + 1) begin
      pipe_bank_q[i] <= pipe_bank_q[i-1];
      pipe_bin_q[i]  <= pipe_bin_q[i-1];
      pipe_tag_q[i]  <= pipe_tag_q[i-1];
    end
    sel_data_q <= pipe_bad_q[MCH_RAM_LAT-1] ? {DATA_W{1'b0}} : read_word;
  end

  // output FIFO; a read is issued only when the FIFO has room for everything in flight
  reg [ENTRY_W-1:0] fifo_mem[0:MCH_REO_FIFO_DEPTH-1];
  reg [MCH_REO_FIFO_AW:0] fifo_wr_q;
  reg [MCH_REO_FIFO_AW:0] fifo_rd_q;
  reg [MCH_REO_FIFO_AW:0] fifo_used_q;
  wire fifo_push;
  wire fifo_pop;
  wire [ENTRY_W-1:0] fifo_head;

  assign fifo_push = pipe_valid_q[MCH_REO_RD_LAT-1];
  assign fifo_pop  = reo_out_valid & reo_out_ready;
  assign fifo_room = (fifo_used_q != FIFO_DEPTH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q   <= {(MCH_REO_FIFO_AW + 1) {1'b0}};
      fifo_rd_q   <= {(MCH_REO_FIFO_AW + 1) {1'b0}};
      fifo_used_q <= {(MCH_REO_FIFO_AW + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_q <= fifo_wr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_q <= fifo_rd_q + 1'b1;
      end
      if (rd_issue && !fifo_pop) begin
        fifo_used_q <= fifo_used_q + 1'b1;
      end else if (!rd_issue && fifo_pop) begin
        fifo_used_q <= fifo_used_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_q[MCH_REO_FIFO_AW-1:0]] <= {
        pipe_tag_q[MCH_REO_RD_LAT-1],
        pipe_last_q[MCH_REO_RD_LAT-1],
        pipe_first_q[MCH_REO_RD_LAT-1],
        pipe_bin_q[MCH_REO_RD_LAT-1],
        sel_data_q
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
