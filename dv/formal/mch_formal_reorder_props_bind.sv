// Bind of the reorder buffer's proof properties
bind mch_reorder mch_formal_reorder_props #(
    .BANKS(MCH_REO_BANKS),
    .BANK_W(MCH_REO_BANK_W),
    .FIFO_AW(MCH_REO_FIFO_AW),
    .FIFO_DEPTH(MCH_REO_FIFO_DEPTH),
    .RD_LAT(MCH_REO_RD_LAT)
) u_formal_props (
    .clk(clk),
    .rst_n(rst_n),
    .bank_state({bank_state_q[2], bank_state_q[1], bank_state_q[0]}),
    .wr_open(wr_open),
    .wr_bank_q(wr_bank_q),
    .wr_store_q(wr_store_q),
    .wr_slot_q(wr_slot_q),
    .rd_issue(rd_issue),
    .rd_bad_q(rd_bad_q),
    .rd_start(rd_start),
    .rd_bank_q(rd_bank_q),
    .pipe_valid_q(pipe_valid_q),
    .fifo_wr_q(fifo_wr_q),
    .fifo_rd_q(fifo_rd_q),
    .fifo_used_q(fifo_used_q)
);
