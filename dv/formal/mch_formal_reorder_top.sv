// Reorder buffer harness: numbered FFT windows in, a free walker and credits, symbol order and
// bins out
module mch_formal_reorder_top (
    clk,
    rst_n,
    in_present,
    in_others_ready,
    in_kind,
    in_ctx,
    in_bad,
    in_last_sym,
    in_big,
    in_bin,
    reo_g_valid,
    reo_g_ctx,
    reo_g,
    walk_want,
    walk_bin,
    walk_end,
    credit_want,
    reo_out_ready
);

  `include "mch_all.vh"
  `include "mch_fft.vh"

  localparam integer DATA_W = MCH_CHAINS * MCH_CPLX_W;
  localparam integer SEQ_W = 4;

  input wire clk;
  input wire rst_n;
  input wire in_present;
  input wire in_others_ready;
  input wire [MCH_KIND_W-1:0] in_kind;
  input wire [MCH_CTX_W-1:0] in_ctx;
  input wire in_bad;
  input wire in_last_sym;
  input wire in_big;
  input wire [2:0] in_bin;
  input wire reo_g_valid;
  input wire [MCH_CTX_W-1:0] reo_g_ctx;
  input wire [MCH_G_W-1:0] reo_g;
  input wire walk_want;
  input wire [2:0] walk_bin;
  input wire walk_end;
  input wire credit_want;
  input wire reo_out_ready;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // window former
  reg [2:0] beat_q;
  reg [MCH_TAG_W-1:0] tag_q;
  reg [SEQ_W-1:0] in_seq_q;
  reg [MCH_TAG_W-1:0] fresh_tag;
  wire in_first = (beat_q == 3'd0);
  wire [MCH_TAG_W-1:0] in_tag = in_first ? fresh_tag : tag_q;
  wire [2:0] in_mask = in_tag[MCH_TAG_NLOG2_LSB] ? 3'd7 : 3'd3;
  wire in_last = (beat_q == in_mask);
  wire reo_in_ready;
  wire reo_in_take = in_present & in_others_ready & reo_in_ready;
  wire in_data = (in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA);

  always @(*) begin
    fresh_tag = {MCH_TAG_W{1'b0}};
    fresh_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W] = in_ctx;
    fresh_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] = in_kind;
    fresh_tag[MCH_TAG_SYM_LSB+:SEQ_W] = in_seq_q;
    fresh_tag[MCH_TAG_LAST_BIT] = in_last_sym;
    fresh_tag[MCH_TAG_BAD_BIT] = in_bad;
    fresh_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W] = in_big ? 4'd3 : 4'd2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q   <= 3'd0;
      in_seq_q <= {SEQ_W{1'b0}};
    end else if (reo_in_take) begin
      beat_q <= in_last ? 3'd0 : beat_q + 1'b1;
      if (in_first && in_data) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (reo_in_take && in_first) begin
      tag_q <= fresh_tag;
    end
  end

  // unit
  wire reo_out_valid;
  wire [DATA_W-1:0] reo_out_data;
  wire [MCH_BIN_W-1:0] reo_out_bin;
  wire reo_out_first;
  wire reo_out_last;
  wire [MCH_TAG_W-1:0] reo_out_tag;
  wire reo_head_valid;
  wire [MCH_TAG_W-1:0] reo_head_tag;
  wire [DATA_W-1:0] reo_walk_data;

  // tracking: walks only the complete record at the head, and sends a credit only for a good
  // record it has popped
  wire walk_valid = walk_want & reo_head_valid & ~reo_head_tag[MCH_TAG_BAD_BIT];
  wire walk_pop = walk_end & reo_head_valid;
  reg [3:0] owed_q;
  wire credit = credit_want & (owed_q != 4'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 4'd0;
    end else begin
      owed_q <= owed_q + {3'd0, walk_pop & ~reo_head_tag[MCH_TAG_BAD_BIT]} - {3'd0, credit};
    end
  end

  mch_reorder u_reorder (
      .clk(clk),
      .rst_n(rst_n),
      .reo_in_take(reo_in_take),
      .reo_in_ready(reo_in_ready),
      .reo_in_data({DATA_W{1'b0}}),
      .reo_in_bin({{(MCH_BIN_W - 3) {1'b0}}, in_bin & in_mask}),
      .reo_in_first(in_first),
      .reo_in_last(in_last),
      .reo_in_tag(in_tag),
      .reo_g_valid(reo_g_valid),
      .reo_g_ctx(reo_g_ctx),
      .reo_g(reo_g),
      .reo_head_valid(reo_head_valid),
      .reo_head_tag(reo_head_tag),
      .reo_walk_valid(walk_valid),
      .reo_walk_bin({{(MCH_BIN_W - 3) {1'b0}}, walk_bin}),
      .reo_walk_pop(walk_pop),
      .reo_walk_data(reo_walk_data),
      .reo_credit(credit),
      .reo_out_valid(reo_out_valid),
      .reo_out_ready(reo_out_ready),
      .reo_out_data(reo_out_data),
      .reo_out_bin(reo_out_bin),
      .reo_out_first(reo_out_first),
      .reo_out_last(reo_out_last),
      .reo_out_tag(reo_out_tag)
  );

  // output order
  reg [SEQ_W-1:0] out_seq_q;
  reg [2:0] out_bin_q;
  wire out_take = reo_out_valid & reo_out_ready;
  wire out_bad = reo_out_tag[MCH_TAG_BAD_BIT];
  wire [2:0] out_mask = reo_out_tag[MCH_TAG_NLOG2_LSB] ? 3'd7 : 3'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seq_q <= {SEQ_W{1'b0}};
      out_bin_q <= 3'd0;
    end else if (out_take) begin
      out_bin_q <= reo_out_last ? 3'd0 : out_bin_q + 1'b1;
      if (reo_out_last) begin
        out_seq_q <= out_seq_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      if (reo_out_valid) begin
        assert (reo_out_tag[MCH_TAG_SYM_LSB+:SEQ_W] == out_seq_q);
        assert (reo_out_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA);
        assert (reo_out_bin == {{(MCH_BIN_W - 3) {1'b0}}, out_bin_q});
        assert (reo_out_first == (out_bin_q == 3'd0));
        assert (reo_out_last == (out_bad || out_bin_q == out_mask));
      end
    end
    if (!rst_n) begin
      assert (!reo_out_valid);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Strengthening invariants for induction. They tie the harness counters to the records,
  // the block ring, the read pipelines and the output FIFO, so that the induction step closes.
  localparam integer BLOCKS = 6;
  localparam integer RECS = 8;
  localparam integer REC_AW = 3;
  localparam integer FIFO_N = 8;
  localparam integer FIFO_AW = 3;
  localparam integer PIPE = 4;
  localparam integer ITEMS = FIFO_N + PIPE;

  function [2:0] span_of;
    input [MCH_TAG_W-1:0] tag;
    begin
      span_of = tag[MCH_TAG_NLOG2_LSB] ? 3'd2 : 3'd1;
    end
  endfunction

  function [2:0] taken_of;
    input [MCH_TAG_W-1:0] tag;
    begin
      taken_of = tag[MCH_TAG_BAD_BIT] ? 3'd0 : span_of(tag);
    end
  endfunction

  function [2:0] mask_of;
    input [MCH_TAG_W-1:0] tag;
    begin
      mask_of = tag[MCH_TAG_NLOG2_LSB] ? 3'd7 : 3'd3;
    end
  endfunction

  function [2:0] ring_next;
    input [2:0] base;
    input [2:0] step;
    reg [3:0] sum;
    begin
      sum = {1'b0, base} + {1'b0, step};
      ring_next = (sum >= BLOCKS) ? sum[2:0] - BLOCKS[2:0] : sum[2:0];
    end
  endfunction

  function in_region;
    input [2:0] block;
    input [2:0] base;
    input [2:0] span;
    reg [2:0] offset;
    begin
      offset = (block >= base) ? block - base : block + BLOCKS[2:0] - base;
      in_region = (offset < span);
    end
  endfunction

  // the fields that follow a symbol through the buffer: sequence, kind, bad, size
  function [SEQ_W+MCH_KIND_W+1:0] key_of;
    input [MCH_TAG_W-1:0] tag;
    begin
      key_of = {
        tag[MCH_TAG_SYM_LSB+:SEQ_W],
        tag[MCH_TAG_KIND_LSB+:MCH_KIND_W],
        tag[MCH_TAG_BAD_BIT],
        tag[MCH_TAG_NLOG2_LSB]
      };
    end
  endfunction

  function size_ok;
    input [MCH_TAG_W-1:0] tag;
    begin
      size_ok = (tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W] == 4'd2) ||
          (tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W] == 4'd3);
    end
  endfunction

  // owners of the reads in flight
  reg [REC_AW:0] walk_owner_q;
  reg [REC_AW:0] out_owner_q;

  always @(posedge clk) begin
    if (walk_valid) begin
      walk_owner_q <= u_reorder.walk_rec_q;
    end
    if (u_reorder.out_issue && !u_reorder.c_bad_q) begin
      out_owner_q <= u_reorder.free_rec_q;
    end
  end

  wire [REC_AW:0] rec_wr = u_reorder.wr_rec_q;
  wire [REC_AW:0] rec_done = u_reorder.done_rec_q;
  wire [REC_AW:0] rec_walk = u_reorder.walk_rec_q;
  wire [REC_AW:0] rec_out = u_reorder.out_rec_q;
  wire [REC_AW:0] rec_free = u_reorder.free_rec_q;
  wire just_freed = u_reorder.out_en_s1 && (out_owner_q == rec_free - 1'b1);
  wire [REC_AW:0] rec_low = rec_free - {{REC_AW{1'b0}}, just_freed};
  wire [REC_AW:0] live = rec_wr - rec_low;
  wire [REC_AW:0] walk_lag = rec_walk - walk_owner_q;
  wire writing = (beat_q != 3'd0) && (tag_q[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA);
  wire [MCH_TAG_W-1:0] wr_last_tag = u_reorder.rec_tag_q[rec_wr[REC_AW-1:0]-1'b1];
  wire [2:0] wr_last_base = u_reorder.rec_base_q[rec_wr[REC_AW-1:0]-1'b1];

  reg [MCH_TAG_W-1:0] inv_tag;
  reg [MCH_TAG_W-1:0] inv_tag_next;
  reg [REC_AW:0] inv_rec;
  reg [4:0] inv_taken;
  reg [4:0] inv_taken_live;
  reg [SEQ_W-1:0] exp_seq;
  reg [2:0] exp_bin;
  reg [1:0] exp_size;
  reg exp_sized;
  reg item_valid;
  reg [MCH_TAG_W-1:0] item_tag;
  reg [MCH_BIN_W-1:0] item_bin;
  reg item_first;
  reg item_last;
  reg [FIFO_AW:0] fifo_fill;
  reg [2*ITEMS+1:0] stream_ok;
  integer k;

  always @(*) begin
    stream_ok = {(2 * ITEMS + 2) {1'b1}};
    inv_taken = 5'd0;
    inv_taken_live = 5'd0;
    for (k = 0; k < RECS; k = k + 1) begin
      inv_rec = rec_low + k[REC_AW:0];
      inv_tag = u_reorder.rec_tag_q[inv_rec[REC_AW-1:0]];
      if (k < live) begin
        inv_taken = inv_taken + {2'd0, taken_of(inv_tag)};
        if (k >= {31'd0, just_freed}) begin
          inv_taken_live = inv_taken_live + {2'd0, taken_of(inv_tag)};
        end
      end
    end

    // output stream: FIFO, the read pipeline, then the pass in progress
    exp_seq = out_seq_q;
    exp_bin = out_bin_q;
    exp_size = 2'b00;
    exp_sized = 1'b0;
    fifo_fill = u_reorder.fifo_wr_q - u_reorder.fifo_rd_q;
    for (k = 0; k < ITEMS; k = k + 1) begin
      if (k < FIFO_N) begin
        item_valid = (k < fifo_fill);
        {item_tag, item_last, item_first, item_bin} =
            u_reorder.fifo_mem[u_reorder.fifo_rd_q[FIFO_AW-1:0] + k[FIFO_AW-1:0]][DATA_W+:MCH_TAG_W+2+MCH_BIN_W];
      end else if (k == FIFO_N) begin
        item_valid = u_reorder.out_push_s4;
        item_tag = u_reorder.out_tag_s4;
        item_last = u_reorder.out_last_s4;
        item_first = u_reorder.out_first_s4;
        item_bin = u_reorder.out_bin_s4;
      end else begin
        item_valid = u_reorder.out_valid_s[ITEMS-k];
        item_tag = u_reorder.out_tag_s[ITEMS-k];
        item_last = u_reorder.out_last_s[ITEMS-k];
        item_first = u_reorder.out_first_s[ITEMS-k];
        item_bin = u_reorder.out_bin_s[ITEMS-k];
      end
      if (item_valid) begin
        stream_ok[2*k] = (item_tag[MCH_TAG_SYM_LSB+:SEQ_W] == exp_seq) &&
            (item_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA) && size_ok(item_tag) &&
            (item_bin == {{(MCH_BIN_W - 3) {1'b0}}, exp_bin}) && (item_first == (exp_bin == 3'd0)) &&
            (item_last == (item_tag[MCH_TAG_BAD_BIT] || exp_bin == mask_of(item_tag)));
        stream_ok[2*k+1] = (exp_bin == 3'd0) || !exp_sized ||
            (exp_size == {item_tag[MCH_TAG_BAD_BIT], item_tag[MCH_TAG_NLOG2_LSB]});
        exp_size = {item_tag[MCH_TAG_BAD_BIT], item_tag[MCH_TAG_NLOG2_LSB]};
        exp_sized = 1'b1;
        if (item_last) begin
          exp_seq = exp_seq + 1'b1;
          exp_bin = 3'd0;
        end else begin
          exp_bin = exp_bin + 1'b1;
        end
      end
    end
    stream_ok[2*ITEMS] = (exp_seq == rec_free[SEQ_W-1:0]);
    if (u_reorder.c_active_q) begin
      stream_ok[2*ITEMS+1] = ({{(MCH_BIN_W - 3) {1'b0}}, exp_bin} == u_reorder.c_count_q) &&
          ((exp_bin == 3'd0) || !exp_sized ||
           (exp_size == {u_reorder.c_tag_q[MCH_TAG_BAD_BIT], u_reorder.c_tag_q[MCH_TAG_NLOG2_LSB]}));
    end else begin
      stream_ok[2*ITEMS+1] = (exp_bin == 3'd0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      // harness window former
      if (beat_q != 3'd0) begin
        assert (beat_q <= mask_of(tag_q) && size_ok(tag_q));
      end
      assert (in_seq_q == rec_wr[SEQ_W-1:0]);

      // writer: the open record is the newest, and its blocks hold the beat being stored
      assert (rec_wr - rec_done == {3'd0, writing} + {3'd0, u_reorder.wr_end_q});
      assert (!(writing && u_reorder.wr_end_q));
      if (writing) begin
        assert (key_of(wr_last_tag) == key_of(tag_q));
        assert (u_reorder.cur_base_q == wr_last_base);
      end
      if (u_reorder.wr_store_q) begin
        assert (writing || u_reorder.wr_end_q);
        assert (!wr_last_tag[MCH_TAG_BAD_BIT]);
        assert (in_region(u_reorder.wr_block_q, wr_last_base, span_of(wr_last_tag)));
      end

      // walk head and the walk read in flight
      if (u_reorder.head_valid_q) begin
        assert (rec_walk != rec_done);
        assert (u_reorder.head_tag_q == u_reorder.rec_tag_q[rec_walk[REC_AW-1:0]]);
        assert (u_reorder.head_base_q == u_reorder.rec_base_q[rec_walk[REC_AW-1:0]]);
        assert (u_reorder.head_mask_q == {9'd0, mask_of(u_reorder.rec_tag_q[rec_walk[REC_AW-1:0]])});
      end
      if (u_reorder.walk_en_s1) begin
        assert (walk_lag <= 1);
        assert (walk_owner_q - rec_free >= rec_out - rec_free);
        assert (walk_owner_q - rec_free < rec_done - rec_free);
        assert (!u_reorder.rec_tag_q[walk_owner_q[REC_AW-1:0]][MCH_TAG_BAD_BIT]);
        assert (in_region(u_reorder.walk_block_s1, u_reorder.rec_base_q[walk_owner_q[REC_AW-1:0]],
                          span_of(u_reorder.rec_tag_q[walk_owner_q[REC_AW-1:0]])));
      end

      // output pass: the next record and the current one
      assert (rec_out - rec_free == {3'd0, u_reorder.c_active_q} + {3'd0, u_reorder.next_valid_q});
      if (u_reorder.next_valid_q) begin
        assert (key_of(u_reorder.next_tag_q) == key_of(u_reorder.rec_tag_q[rec_out[REC_AW-1:0]-1'b1]));
        assert (u_reorder.next_base_q == u_reorder.rec_base_q[rec_out[REC_AW-1:0]-1'b1]);
        assert (u_reorder.next_mask_q == {9'd0, mask_of(u_reorder.next_tag_q)});
        assert (u_reorder.next_span_q == {1'b0, span_of(u_reorder.next_tag_q)});
      end
      if (u_reorder.c_active_q) begin
        assert (key_of(u_reorder.c_tag_q) == key_of(u_reorder.rec_tag_q[rec_free[REC_AW-1:0]]));
        assert (u_reorder.c_bad_q == u_reorder.c_tag_q[MCH_TAG_BAD_BIT]);
        assert (u_reorder.c_base_q == u_reorder.rec_base_q[rec_free[REC_AW-1:0]]);
        assert (u_reorder.c_span_q == {1'b0, span_of(u_reorder.c_tag_q)});
        assert (u_reorder.c_mask_q == {9'd0, mask_of(u_reorder.c_tag_q)});
        assert (u_reorder.c_count_q <= u_reorder.c_mask_q);
        assert (!u_reorder.c_bad_q || u_reorder.c_count_q == 0);
      end
      if (u_reorder.out_en_s1) begin
        assert (out_owner_q == rec_free || just_freed);
        assert (!u_reorder.rec_tag_q[out_owner_q[REC_AW-1:0]][MCH_TAG_BAD_BIT]);
        assert (in_region(u_reorder.out_block_s1, u_reorder.rec_base_q[out_owner_q[REC_AW-1:0]],
                          span_of(u_reorder.rec_tag_q[out_owner_q[REC_AW-1:0]])));
      end

      // records in use, including one freed while its last read is in flight, lie end to end
      // in the ring, and the free count is what they leave
      assert (live <= RECS);
      assert (u_reorder.alloc_q < BLOCKS);
      for (k = 0; k < RECS; k = k + 1) begin
        if (k < live) begin
          assert (u_reorder.rec_tag_q[rec_low[REC_AW-1:0]+k[REC_AW-1:0]][MCH_TAG_SYM_LSB+:SEQ_W] ==
                  rec_low[SEQ_W-1:0] + k[SEQ_W-1:0]);
          assert (u_reorder.rec_tag_q[rec_low[REC_AW-1:0]+k[REC_AW-1:0]][MCH_TAG_KIND_LSB+:MCH_KIND_W] ==
                  MCH_KIND_DATA);
          assert (size_ok(u_reorder.rec_tag_q[rec_low[REC_AW-1:0]+k[REC_AW-1:0]]));
          assert (u_reorder.rec_base_q[rec_low[REC_AW-1:0]+k[REC_AW-1:0]] < BLOCKS);
          if (k + 1 < live) begin
            assert (u_reorder.rec_base_q[rec_low[REC_AW-1:0]+k[REC_AW-1:0]+1'b1] ==
                    ring_next(u_reorder.rec_base_q[rec_low[REC_AW-1:0]+k[REC_AW-1:0]],
                              taken_of(u_reorder.rec_tag_q[rec_low[REC_AW-1:0]+k[REC_AW-1:0]])));
          end else begin
            assert (u_reorder.alloc_q ==
                    ring_next(u_reorder.rec_base_q[rec_low[REC_AW-1:0]+k[REC_AW-1:0]],
                              taken_of(u_reorder.rec_tag_q[rec_low[REC_AW-1:0]+k[REC_AW-1:0]])));
          end
        end
      end
      assert (inv_taken <= BLOCKS);
      assert (u_reorder.free_blocks_q == BLOCKS - inv_taken_live[3:0]);

      // output stream in order, continued by the pass in progress
      assert (fifo_fill <= FIFO_N);
      assert (&stream_ok);
    end
  end

endmodule
