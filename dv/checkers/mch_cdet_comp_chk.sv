// Bound checker of the detector's gain compensation: reference taken only at a reference sample,
// and a sample at the reference offset passes unchanged
module mch_cdet_comp_chk (
    clk,
    rst_n,
    comp_in_valid,
    comp_in_take,
    comp_in_data,
    comp_in_offset,
    ref_now,
    ref_q,
    comp_out_data
);

  `include "mch_all.vh"
  `include "mch_cond.vh"

  input wire clk;
  input wire rst_n;
  input wire comp_in_valid;
  input wire comp_in_take;
  input wire [MCH_SAMPLE_W-1:0] comp_in_data;
  input wire [MCH_COND_OFFSET_W-1:0] comp_in_offset;
  input wire [MCH_COND_OFFSET_W-1:0] ref_now;
  input wire [MCH_COND_OFFSET_W-1:0] ref_q;
  input wire [MCH_SAMPLE_W-1:0] comp_out_data;

  a_reference_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) ref_q != $past(
      ref_q
  ) |-> $past(
      comp_in_valid && comp_in_take
  ))
  else $error("cdet: compensation reference moved outside a reference sample");

  a_unit_factor :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_in_valid && ref_now == comp_in_offset |-> ##3 comp_out_data == $past(
      comp_in_data, 3
  ))
  else $error("cdet: sample at the reference offset changed by the compensation");

endmodule
