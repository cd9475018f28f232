// Bound checker of the channel estimator: output handshake, bank ownership and port sharing
module mch_chest_chk (
    clk,
    rst_n,
    chest_in_take,
    chest_in_ready,
    chest_in_first,
    chest_in_tag,
    chest_out_valid,
    chest_out_ready,
    chest_out_y,
    chest_out_h,
    chest_out_bin,
    chest_out_last,
    chest_out_tag,
    chest_go_valid,
    chest_res_valid,
    chest_snap_valid,
    chest_cy_valid,
    chest_cy_ready,
    chest_fine_valid,
    bank_busy,
    next_bank,
    y_write,
    y_read,
    pass_busy,
    pass_bank,
    outp_h_en,
    outp_h_bank,
    pass_snap_valid,
    outp_snap_valid,
    out_count
);

  `include "mch_all.vh"

  input wire clk;
  input wire rst_n;
  input wire chest_in_take;
  input wire chest_in_ready;
  input wire chest_in_first;
  input wire [MCH_TAG_W-1:0] chest_in_tag;
  input wire chest_out_valid;
  input wire chest_out_ready;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_out_y;
  input wire [MCH_CHAINS*MCH_CPLX_W-1:0] chest_out_h;
  input wire [MCH_BIN_W-1:0] chest_out_bin;
  input wire chest_out_last;
  input wire [MCH_TAG_W-1:0] chest_out_tag;
  input wire chest_go_valid;
  input wire chest_res_valid;
  input wire chest_snap_valid;
  input wire chest_cy_valid;
  input wire chest_cy_ready;
  input wire chest_fine_valid;
  input wire [1:0] bank_busy;
  input wire next_bank;
  input wire y_write;
  input wire y_read;
  input wire pass_busy;
  input wire pass_bank;
  input wire outp_h_en;
  input wire outp_h_bank;
  input wire pass_snap_valid;
  input wire outp_snap_valid;
  input wire [1:0] out_count;

  wire in_full_first = chest_in_take && chest_in_first && !chest_in_tag[MCH_TAG_BAD_BIT] &&
      (chest_in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_FULL);

  // output beats hold until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chest_out_valid && !chest_out_ready) |=> (chest_out_valid && $stable(
      chest_out_y
  ) && $stable(
      chest_out_h
  ) && $stable(
      chest_out_bin
  ) && $stable(
      chest_out_last
  ) && $stable(
      chest_out_tag
  )));

  // a full-band preamble enters only a released bank
  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_full_first |-> !bank_busy[next_bank]);

  // the channel pass and an output pass never share a bank's port
  a_bank_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pass_busy && outp_h_en && (outp_h_bank == pass_bank)));

  // the preamble store is written and read at different times
  a_store_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(y_write && y_read));

  // the snapshot port has one source a cycle
  a_snap_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(pass_snap_valid && outp_snap_valid));

  // go and the channel result leave together
  a_go_result :
  assert property (@(posedge clk) disable iff (!rst_n) chest_go_valid == chest_res_valid);

  // a window shift is only requested with the burst's result
  a_fine_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) chest_fine_valid |-> chest_res_valid);

  // an output-pass snapshot leaves three cycles after its bin was taken, which
  // keeps it inside the margin tracking leaves after a symbol's last bin
  a_snap_timing :
  assert property (@(posedge clk) disable iff (!rst_n) outp_snap_valid |-> $past(
      chest_cy_valid && chest_cy_ready, 3
  ));

  // at most two bursts hold a bank
  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= 2'd2);

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset checks start there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  // nothing is taken and nothing leaves while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> (!chest_in_ready && !chest_cy_ready &&
      !chest_out_valid && !chest_go_valid && !chest_res_valid && !chest_snap_valid));

endmodule
