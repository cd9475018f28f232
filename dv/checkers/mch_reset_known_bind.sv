// Control state that reset must set: the record clients' queue pointers and counts, which decide
// whether a unit's per-burst copy of its record fields has arrived
bind mch_rec_client mch_reset_known_chk #(
    .WIDTH(4 * AW + 3 * CW)
) u_reset_known_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state({tail_q, ask_q, fill_q, head_q, asks_q, flight_q, filled_q})
);
