// Bind of the reorder buffer's proof properties
bind mch_reorder mch_formal_reorder_props #(
    .BLOCKS(BLOCKS),
    .BLOCK_W(BLOCK_W),
    .REC_AW(REC_AW),
    .FIFO_AW(MCH_REO_FIFO_AW),
    .FIFO_DEPTH(MCH_REO_FIFO_DEPTH),
    .PIPE(PIPE)
) u_formal_props (
    .clk(clk),
    .rst_n(rst_n),
    .write_en(wr_store_q),
    .write_block(wr_block_q),
    .walk_en(walk_en_s1),
    .walk_block(walk_block_s1),
    .out_en(out_en_s1),
    .out_block(out_block_s1),
    .free_blocks(free_blocks_q),
    .wr_rec(wr_rec_q),
    .done_rec(done_rec_q),
    .walk_rec(walk_rec_q),
    .out_rec(out_rec_q),
    .free_rec(free_rec_q),
    .out_valid_s(out_valid_s),
    .out_push(out_push_s4),
    .fifo_wr_q(fifo_wr_q),
    .fifo_rd_q(fifo_rd_q),
    .fifo_used_q(fifo_used_q)
);
