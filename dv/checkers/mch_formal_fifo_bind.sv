// Bind of the common FIFO's model checker
bind mch_fifo mch_formal_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .AW(AW)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_push(fifo_push),
    .fifo_in(fifo_in),
    .fifo_pop(fifo_pop),
    .fifo_out(fifo_out),
    .fifo_empty(fifo_empty),
    .fifo_count(fifo_count)
);
