// Simulation twin of the last stage's proof: every data bin taken leaves once and in order, every
// burst gets one done pulse, and both happen within DRAIN cycles of a quiet input and ready output
module mch_formal_symout_chk #(
    parameter integer DRAIN = 12
) (
    input logic clk,
    input logic rst_n,
    input logic sym_in_valid,
    input logic sym_in_ready,
    input logic [1:0] sym_in_class,
    input logic sym_in_last,
    input logic tag_last,
    input logic tag_bad,
    input logic [127:0] sym_in_y,
    input logic [127:0] sym_in_h,
    input logic [3:0] chain_mask,
    input logic m_sym_tvalid,
    input logic m_sym_tready,
    input logic [7:0] m_sym_tuser,
    input logic [255:0] m_sym_tdata,
    input logic sym_done_valid
);

  localparam logic [1:0] ClassData = 2'd1;

  logic [255:0] pending[$];
  logic [255:0] expected;
  logic [255:0] taken_q;
  logic [3:0] taken_mask_q;
  logic taken_new_q;
  logic open_q;
  int end_count;
  int done_count;
  int quiet;
  logic mismatch_q;
  logic invented_q;
  logic extra_done_q;

  wire take = sym_in_valid && sym_in_ready;
  wire data_take = take && sym_in_class == ClassData && !tag_bad;
  wire end_take = take && (tag_bad || (sym_in_last && tag_last));
  wire data_out = m_sym_tvalid && m_sym_tready && !m_sym_tuser[3] && !m_sym_tuser[2];

  // the beat that a taken bin must become, with the chain mask that came with it
  function automatic logic [255:0] beat(input logic [255:0] bin, input logic [3:0] mask);
    beat = '0;
    for (int c = 0; c < 4; c++) begin
      if (mask[c]) begin
        beat[64*c+:32] = bin[32*c+:32];
        beat[64*c+32+:32] = bin[128+32*c+:32];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      taken_new_q <= 1'b0;
      open_q <= 1'b0;
      end_count <= 0;
      done_count <= 0;
      quiet <= 0;
      mismatch_q <= 1'b0;
      invented_q <= 1'b0;
      extra_done_q <= 1'b0;
    end else begin
      mismatch_q <= 1'b0;
      invented_q <= 1'b0;
      extra_done_q <= 1'b0;
      if (taken_new_q) pending.push_back(beat(taken_q, taken_mask_q));
      taken_new_q <= data_take;
      if (data_take) begin
        taken_q <= {sym_in_h, sym_in_y};
        taken_mask_q <= chain_mask;
      end
      if (data_out) begin
        if (pending.size() == 0) begin
          invented_q <= 1'b1;
        end else begin
          expected = pending.pop_front();
          mismatch_q <= expected != m_sym_tdata;
        end
      end
      if (end_take) begin
        open_q <= 1'b0;
      end else if (data_take) begin
        open_q <= 1'b1;
      end
      end_count <= end_count + end_take;
      done_count <= done_count + sym_done_valid;
      extra_done_q <= sym_done_valid && done_count >= end_count;
      quiet <= (take || !m_sym_tready) ? 0 : ((quiet < DRAIN) ? quiet + 1 : quiet);
    end
  end

  // order, and nothing duplicated or invented
  data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !mismatch_q && !invented_q);
  one_done_per_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !extra_done_q);

  // nothing lost: a quiet input and a ready output drain everything but the held bin
  drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet == DRAIN |-> pending.size() + taken_new_q == open_q && done_count == end_count && !m_sym_tvalid);

endmodule
