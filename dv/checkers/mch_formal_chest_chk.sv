// Channel-store block allocation: ownership model, release order and size, store accesses
module mch_formal_chest_chk #(
    parameter integer CTX_NUM = 32,
    parameter integer CTX_W = 5,
    parameter integer BLK_W = 5,
    parameter integer BLOCKS = 24,
    parameter integer STORE_AW = 10,
    parameter integer NLOG2_W = 4,
    parameter integer NLOG2_MIN = 8,
    parameter integer NLOG2_MAX = 12,
    parameter integer BLK_LOG2 = 9,
    parameter integer STATE_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic in_take,
    input logic in_ready,
    input logic full_first,
    input logic [CTX_W-1:0] in_ctx,
    input logic [NLOG2_W-1:0] in_nlog2,
    input logic [NLOG2_W-1:0] rec_nlog2,
    input logic [BLK_W:0] in_blocks,
    input logic [BLK_W:0] free_blocks,
    input logic [CTX_NUM*BLK_W-1:0] base_of_ctx,
    input logic y_busy,
    input logic [STATE_W-1:0] bstate,
    input logic result_now,
    input logic [CTX_W-1:0] act_ctx,
    input logic [BLK_W-1:0] act_base,
    input logic [NLOG2_W-1:0] act_nlog2,
    input logic pass_busy,
    input logic pass_write,
    input logic [STORE_AW-1:0] pass_addr,
    input logic [BLK_W-1:0] pass_blk,
    input logic outp_en,
    input logic outp_we,
    input logic [BLK_W-1:0] outp_slot,
    input logic [STORE_AW-1:0] outp_addr,
    input logic [BLK_W-1:0] outp_blk,
    input logic end_valid,
    input logic [BLK_W-1:0] end_slot,
    input logic [BLK_W:0] end_blocks
);

  localparam logic [STATE_W-1:0] BsSlope = 2;
  localparam logic [STATE_W-1:0] BsSmooth = 5;
  localparam integer SEQ_W = CTX_W + 1;

  function automatic logic [BLK_W:0] blocks_of(input logic [NLOG2_W-1:0] nlog2);
    return (int'(nlog2) <= BLK_LOG2) ? (BLK_W + 1)'(1) : (BLK_W + 1)'(1 << (int'(nlog2) - BLK_LOG2));
  endfunction

  function automatic logic [STORE_AW:0] words_of(input logic [NLOG2_W-1:0] nlog2);
    return (STORE_AW + 1)'(1 << (int'(nlog2) - 2));
  endfunction

  function automatic logic in_region(input logic [BLK_W-1:0] block, input logic [BLK_W-1:0] base,
                                     input logic [BLK_W:0] count);
    int offset;
    offset = (block >= base) ? int'(block) - int'(base) : int'(block) + BLOCKS - int'(base);
    return offset < int'(count);
  endfunction

  // who holds which blocks, in allocation order
  logic [CTX_NUM-1:0] held_q;
  logic [CTX_NUM-1:0] result_q;
  logic [BLK_W:0] count_q[CTX_NUM];
  logic [NLOG2_W-1:0] size_q[CTX_NUM];
  logic [SEQ_W-1:0] seq_q[CTX_NUM];
  logic [SEQ_W-1:0] next_seq_q;
  logic [SEQ_W-1:0] old_seq_q;

  // the output pass names a burst by its base block, so look up the holder with that base
  logic [CTX_W-1:0] old_ctx;
  logic old_found;
  logic [CTX_W-1:0] outp_ctx;
  logic outp_found;

  always_comb begin
    old_ctx = '0;
    old_found = 1'b0;
    outp_ctx = '0;
    outp_found = 1'b0;
    for (int c = 0; c < CTX_NUM; c++) begin
      if (held_q[c] && seq_q[c] == old_seq_q) begin
        old_ctx = CTX_W'(c);
        old_found = 1'b1;
      end
      if (held_q[c] && base_of_ctx[c*BLK_W+:BLK_W] == outp_slot) begin
        outp_ctx = CTX_W'(c);
        outp_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      result_q <= '0;
      next_seq_q <= '0;
      old_seq_q <= '0;
    end else begin
      if (end_valid) begin
        held_q[old_ctx] <= 1'b0;
        old_seq_q <= old_seq_q + 1'b1;
      end
      if (result_now) begin
        result_q[act_ctx] <= 1'b1;
      end
      if (full_first) begin
        held_q[in_ctx] <= 1'b1;
        result_q[in_ctx] <= 1'b0;
        next_seq_q <= next_seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && full_first) begin
      count_q[in_ctx] <= in_blocks;
      size_q[in_ctx] <= in_nlog2;
      seq_q[in_ctx] <= next_seq_q;
    end
  end

  // a burst released in the previous cycle, whose last write-back may still come
  logic late_q;
  logic [BLK_W-1:0] late_base_q;
  logic [BLK_W:0] late_count_q;
  logic [NLOG2_W-1:0] late_size_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
      late_base_q <= '0;
      late_count_q <= '0;
      late_size_q <= '0;
    end else begin
      late_q <= end_valid;
      late_base_q <= end_slot;
      late_count_q <= count_q[old_ctx];
      late_size_q <= size_q[old_ctx];
    end
  end

  logic [BLK_W+SEQ_W:0] held_sum;

  always_comb begin
    held_sum = '0;
    for (int c = 0; c < CTX_NUM; c++) begin
      if (held_q[c]) held_sum += (BLK_W + SEQ_W + 1)'(count_q[c]);
    end
  end

  // the burst of an output access, the one released last cycle only for its late write-back
  wire outp_late = !(outp_found && result_q[outp_ctx]);
  wire [BLK_W:0] outp_count = outp_late ? late_count_q : count_q[outp_ctx];
  wire [NLOG2_W-1:0] outp_size = outp_late ? late_size_q : size_q[outp_ctx];

  // rules of the neighbours, which the proof assumes
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_take |-> in_ready);
  a_full_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) full_first |-> !held_q[in_ctx]);
  a_full_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      full_first |-> int'(in_nlog2) >= NLOG2_MIN && int'(in_nlog2) <= NLOG2_MAX && rec_nlog2 == in_nlog2);
  a_end_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> old_found && result_q[old_ctx] && end_slot == base_of_ctx[old_ctx*BLK_W+:BLK_W]);
  a_outp_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      outp_en |-> (outp_found && result_q[outp_ctx] || outp_we && late_q && outp_slot == late_base_q) &&
      (STORE_AW + 1)'(outp_addr) < words_of(outp_size));
  a_pass_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_busy |-> y_busy && (bstate == BsSlope || bstate == BsSmooth));
  a_pass_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_busy && pass_write |-> (STORE_AW + 1)'(pass_addr) < words_of(act_nlog2));

  // free count and release size
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(free_blocks) + int'(held_sum) == BLOCKS);
  a_end_size :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> end_blocks == count_q[old_ctx]);

  // every store access inside its own burst's blocks, and the two passes apart
  a_pass_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_busy && pass_write |-> held_q[act_ctx] && in_region(pass_blk, act_base, count_q[act_ctx]));
  a_outp_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      outp_en |-> in_region(outp_blk, outp_slot, outp_count));
  a_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pass_busy && pass_write && outp_en && pass_blk == outp_blk));

endmodule
