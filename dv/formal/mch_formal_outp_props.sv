// Channel estimator output pass for the prover, bound into mch_chest_outp at a hold queue of 8
module mch_formal_outp_props #(
    parameter integer HQ_DEPTH = 8,
    parameter integer HQ_AW = 3,
    parameter integer ENTRY_W = 319,
    parameter integer WORD_W = 320,
    parameter integer PF_DEPTH = 4,
    parameter integer DQ_DEPTH = 16,
    parameter integer DQ_AW = 4,
    parameter integer DF_W = 6,
    parameter integer TAKE = 10,
    parameter integer BACK = 6,
    parameter integer MAX_AGE = 21,
    parameter integer HR_STAGE = 6,
    parameter integer PICK_D = 6,
    parameter integer HRQ_DEPTH = 8,
    parameter integer HRQ_AW = 3
) (
    input wire clk,
    input wire rst_n,
    input wire cy_valid,
    input wire cy_ready,
    input wire [1:0] in_mark,
    input wire term_ack,
    input wire out_valid,
    input wire out_ready,
    input wire [1:0] out_mark,
    input wire [TAKE-1:0] tk_valid,
    input wire [2*TAKE-1:0] tk_mark,
    input wire push,
    input wire push_bad,
    input wire push_pilot,
    input wire push_half_end,
    input wire hq_full,
    input wire [HQ_AW:0] wr_ptr,
    input wire [HQ_AW:0] rel_ptr,
    input wire [HQ_AW:0] rd_ptr,
    input wire seg_open,
    input wire [DF_W-1:0] seg_dist,
    input wire rd_issue,
    input wire [HQ_DEPTH*WORD_W-1:0] q_words,
    input wire [1:0] rd_pipe,
    input wire [WORD_W-1:0] rd_word_s1,
    input wire [WORD_W-1:0] rd_word_s2,
    input wire [2:0] pf_count,
    input wire [1:0] pf_rd,
    input wire [1:0] pf_wr,
    input wire [PF_DEPTH*ENTRY_W-1:0] pf_entries,
    input wire pf_pop,
    input wire take_pilot,
    input wire [DQ_AW:0] dq_wr,
    input wire [DQ_AW:0] dq_rd,
    input wire [BACK-1:0] bk_valid,
    input wire [2*BACK-1:0] bk_mark,
    input wire [HRQ_AW:0] hrq_count,
    input wire [PICK_D-1:0] pick_pending,
    input wire hrq_pop
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  // hold-queue entry fields, from bit 0 up
  localparam integer E_BAD = MCH_CHEST_BLK_W + MCH_TAG_W + 2;
  localparam integer E_CLS = MCH_CHEST_BLK_W + MCH_TAG_W + 5 + MCH_BIN_W;
  localparam integer E_Y = E_CLS + MCH_CLASS_W + MCH_CHAINS * MCH_CPLX_W;

  // locations, oldest first: release stages, prefetch, read pipeline, queue, taking stages
  localparam integer L_PF = BACK;
  localparam integer L_RD = L_PF + PF_DEPTH;
  localparam integer L_Q = L_RD + 2;
  localparam integer L_TK = L_Q + HQ_DEPTH;
  localparam integer NLOC = L_TK + TAKE;
  localparam integer COUNT_W = 6;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire take = cy_valid & cy_ready;
  wire leave = out_valid & out_ready;
  wire [HQ_AW:0] held = wr_ptr - rd_ptr;
  wire [HQ_AW:0] unreleased = wr_ptr - rel_ptr;
  wire [HQ_AW:0] readable = rel_ptr - rd_ptr;
  wire [DQ_AW:0] deltas = dq_wr - dq_rd;

  // items entered and left, and the place of each marked bin in the entry order
  reg [COUNT_W-1:0] entered_q;
  reg [COUNT_W-1:0] left_q;
  reg [1:0] mark_in_q;
  reg [1:0] mark_out_q;
  reg [COUNT_W-1:0] seq_q[0:1];
  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_q <= {COUNT_W{1'b0}};
      left_q <= {COUNT_W{1'b0}};
      mark_in_q <= 2'b00;
      mark_out_q <= 2'b00;
      seq_q[0] <= {COUNT_W{1'b0}};
      seq_q[1] <= {COUNT_W{1'b0}};
    end else begin
      entered_q <= entered_q + {{(COUNT_W - 1) {1'b0}}, take | term_ack};
      left_q <= left_q + {{(COUNT_W - 1) {1'b0}}, leave};
      if (take) begin
        mark_in_q <= mark_in_q | in_mark;
      end
      if (leave) begin
        mark_out_q <= mark_out_q | out_mark;
      end
      for (b = 0; b < 2; b = b + 1) begin
        if (take && in_mark[b]) begin
          seq_q[b] <= entered_q;
        end
      end
    end
  end

  // environment: reset first, each mark on at most one taken bin, the second after the first
  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (take) begin
      assume (in_mark != 2'b11);
      assume (!(in_mark[0] && mark_in_q[0]));
      assume (!(in_mark[1] && (mark_in_q[1] || !mark_in_q[0])));
    end
  end

  // every location that can hold an item, with its marks and whether it holds a pilot
  reg loc_valid[0:NLOC-1];
  reg [1:0] loc_mark[0:NLOC-1];
  reg loc_pilot[0:NLOC-1];
  reg [COUNT_W-1:0] loc_rank[0:NLOC-1];
  reg [COUNT_W-1:0] in_flight;
  reg [COUNT_W-1:0] pilots_held;
  reg [COUNT_W-1:0] mark_count[0:1];
  reg [COUNT_W-1:0] mark_rank[0:1];
  reg [COUNT_W-1:0] mark_loc[0:1];
  reg [WORD_W-1:0] q_word;
  reg [ENTRY_W-1:0] pf_entry;
  reg [HQ_AW:0] q_slot;
  reg [1:0] pf_slot;
  integer l;
  integer j;

  always @(*) begin
    for (j = 0; j < BACK; j = j + 1) begin
      loc_valid[j] = bk_valid[BACK-1-j];
      loc_mark[j] = bk_mark[2*(BACK-1-j)+:2];
      loc_pilot[j] = 1'b0;
    end
    for (j = 0; j < PF_DEPTH; j = j + 1) begin
      pf_slot = pf_rd + j[1:0];
      pf_entry = pf_entries[pf_slot*ENTRY_W+:ENTRY_W];
      loc_valid[L_PF+j] = j < pf_count;
      loc_mark[L_PF+j] = pf_entry[E_Y+:2];
      loc_pilot[L_PF+j] = ~pf_entry[E_BAD] & (pf_entry[E_CLS+:MCH_CLASS_W] == MCH_CLASS_PILOT);
    end
    loc_valid[L_RD] = rd_pipe[1];
    loc_mark[L_RD] = rd_word_s2[E_Y+:2];
    loc_pilot[L_RD] = ~rd_word_s2[E_BAD] & (rd_word_s2[E_CLS+:MCH_CLASS_W] == MCH_CLASS_PILOT);
    loc_valid[L_RD+1] = rd_pipe[0];
    loc_mark[L_RD+1] = rd_word_s1[E_Y+:2];
    loc_pilot[L_RD+1] = ~rd_word_s1[E_BAD] & (rd_word_s1[E_CLS+:MCH_CLASS_W] == MCH_CLASS_PILOT);
    for (j = 0; j < HQ_DEPTH; j = j + 1) begin
      q_slot = rd_ptr + j[HQ_AW:0];
      q_word = q_words[q_slot[HQ_AW-1:0]*WORD_W+:WORD_W];
      loc_valid[L_Q+j] = j < held;
      loc_mark[L_Q+j] = q_word[E_Y+:2];
      loc_pilot[L_Q+j] = ~q_word[E_BAD] & (q_word[E_CLS+:MCH_CLASS_W] == MCH_CLASS_PILOT);
    end
    for (j = 0; j < TAKE; j = j + 1) begin
      loc_valid[L_TK+j] = tk_valid[TAKE-1-j];
      loc_mark[L_TK+j] = tk_mark[2*(TAKE-1-j)+:2];
      loc_pilot[L_TK+j] = 1'b0;
    end

    in_flight = {COUNT_W{1'b0}};
    pilots_held = {COUNT_W{1'b0}};
    mark_count[0] = {COUNT_W{1'b0}};
    mark_count[1] = {COUNT_W{1'b0}};
    mark_rank[0] = {COUNT_W{1'b0}};
    mark_rank[1] = {COUNT_W{1'b0}};
    mark_loc[0] = {COUNT_W{1'b0}};
    mark_loc[1] = {COUNT_W{1'b0}};
    for (l = 0; l < NLOC; l = l + 1) begin
      loc_rank[l] = in_flight;
      if (loc_valid[l]) begin
        in_flight = in_flight + 1'b1;
        if (loc_pilot[l]) begin
          pilots_held = pilots_held + 1'b1;
        end
        for (b = 0; b < 2; b = b + 1) begin
          if (loc_mark[l][b]) begin
            mark_count[b] = mark_count[b] + 1'b1;
            mark_rank[b] = loc_rank[l];
            mark_loc[b] = l[COUNT_W-1:0];
          end
        end
      end
    end
  end

  // A released bin's remaining output-ready cycles: one per release stage, one per item ahead, and
  // the read pipeline's start-up. Every cycle with the output ready lowers the cost, and no cycle
  // raises it.
  wire [COUNT_W-1:0] conveyor = {{(COUNT_W - 3) {1'b0}}, pf_count} + rd_pipe[0] + rd_pipe[1];
  wire [COUNT_W-1:0] start_up = (conveyor < 3) ? 3 - conveyor : 0;
  reg released[0:1];
  reg [COUNT_W-1:0] cost[0:1];
  reg [COUNT_W-1:0] age_q[0:1];

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      released[b] = mark_in_q[b] & ~mark_out_q[b] & (mark_loc[b] < L_Q + readable);
      if (mark_loc[b] < L_PF) begin
        cost[b] = mark_loc[b];
      end else if (mark_loc[b] < L_RD) begin
        cost[b] = mark_loc[b] - L_PF + BACK;
      end else if (mark_loc[b] == L_RD) begin
        cost[b] = BACK + pf_count + 1;
      end else if (mark_loc[b] == L_RD + 1) begin
        cost[b] = BACK + pf_count + rd_pipe[1] + 2;
      end else begin
        cost[b] = BACK + conveyor + (mark_loc[b] - L_Q) + 3 + start_up;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q[0] <= {COUNT_W{1'b0}};
      age_q[1] <= {COUNT_W{1'b0}};
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        if (take && in_mark[b]) begin
          age_q[b] <= {COUNT_W{1'b0}};
        end else if (released[b] && out_ready && age_q[b] != {COUNT_W{1'b1}}) begin
          age_q[b] <= age_q[b] + 1'b1;
        end
      end
    end
  end

  // pushes seen last cycle
  reg push_pilot_q;
  reg push_all_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_pilot_q <= 1'b0;
      push_all_q <= 1'b0;
    end else begin
      push_pilot_q <= push & ~push_bad & push_pilot & ~push_half_end;
      push_all_q <= push & (push_bad | push_half_end);
    end
  end

  // beats in the first taking stages, and picks still on their way to the Hr queue
  integer hs;
  reg [4:0] tk_front;
  reg [4:0] pick_count;
  // a pick waits for a beat taken that many cycles ago, which is no further than that stage
  reg [4:0] pick_upto[0:PICK_D-1];
  reg [4:0] tk_upto[0:PICK_D-1];

  always @(*) begin
    tk_front = 5'd0;
    for (hs = 0; hs <= HR_STAGE; hs = hs + 1) begin
      tk_front = tk_front + {4'd0, tk_valid[hs]};
      if (hs < PICK_D) begin
        tk_upto[hs] = tk_front;
      end
    end
    pick_count = 5'd0;
    for (hs = 0; hs < PICK_D; hs = hs + 1) begin
      pick_count = pick_count + {4'd0, pick_pending[hs]};
      pick_upto[hs] = pick_count;
    end
  end

  reg run_prev_q;
  reg [HQ_AW:0] rel_prev_q;
  wire [7:0] seg_len = seg_open ? seg_dist + 8'd1 : 8'd0;

  always @(posedge clk) begin
    run_prev_q <= rst_n;
    rel_prev_q <= rel_ptr;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!out_valid && !cy_ready && !term_ack);
    end
    if (rst_n && !init_q) begin
      // one item a cycle enters, and nothing is lost or made up on the way
      assert (!(take && term_ack));
      assert (entered_q - left_q == in_flight);
      assert (out_valid == bk_valid[BACK-1]);

      // hold queue within its depth, read only where released, released in order and once
      assert (held <= HQ_DEPTH);
      assert (!push || !hq_full);
      assert (readable <= held);
      assert (!rd_issue || readable != 0);
      if (run_prev_q) begin
        assert (rel_ptr - rel_prev_q <= wr_ptr - rel_prev_q);
      end

      // the unreleased entries are the open segment, a pilot releases every entry ahead of
      // it, and a bad beat or the last beat of a half releases every entry
      assert (seg_len == unreleased);
      if (push_pilot_q) begin
        assert (unreleased == 1);
      end
      if (push_all_q) begin
        assert (unreleased == 0);
      end

      // prefetch within its depth
      assert (pf_count + rd_pipe[0] + rd_pipe[1] <= PF_DEPTH);
      assert (!pf_pop || pf_count != 0);
      assert (pf_wr - pf_rd == pf_count[1:0]);

      // one Hr value for every beat in stages 0 to HR_STAGE whose pick is done
      assert (hrq_count <= HRQ_DEPTH);
      assert (!hrq_pop || hrq_count != 0);
      assert (tk_front == hrq_count + pick_count);
      for (hs = 0; hs < PICK_D; hs = hs + 1) begin
        assert (pick_upto[hs] <= tk_upto[hs]);
      end

      // one pilot delta for each pilot between the queue's input and the release stages
      assert (deltas == pilots_held);
      assert (deltas <= DQ_DEPTH);
      assert (!(push && push_pilot && !push_bad) || deltas < DQ_DEPTH);
      assert (!take_pilot || deltas != 0);

      // a marked bin leaves once, only after it was taken, exactly in its turn
      if (leave) begin
        assert ((out_mark & ~(mark_in_q & ~mark_out_q)) == 2'b00);
        for (b = 0; b < 2; b = b + 1) begin
          if (out_mark[b]) begin
            assert (left_q == seq_q[b]);
          end
        end
      end
      assert ((mark_out_q & ~mark_in_q) == 2'b00);
      assert (!mark_in_q[1] || mark_in_q[0]);
      assert (!mark_out_q[1] || mark_out_q[0]);
      if (mark_in_q[1] && !mark_out_q[0]) begin
        assert (seq_q[1] - left_q > seq_q[0] - left_q);
      end
      for (b = 0; b < 2; b = b + 1) begin
        assert (mark_count[b] == {{(COUNT_W - 1) {1'b0}}, mark_in_q[b] & ~mark_out_q[b]});
        if (mark_in_q[b] && !mark_out_q[b]) begin
          assert (mark_rank[b] == seq_q[b] - left_q);
        end
        // a released bin leaves by the MAX_AGE-th cycle with the output ready
        if (released[b]) begin
          assert (age_q[b] < MAX_AGE);
          assert (age_q[b] + cost[b] < MAX_AGE);
        end
        if (mark_in_q[b] && !mark_out_q[b] && !released[b]) begin
          assert (age_q[b] == 0);
        end
      end
    end
  end

  // a full queue with an open segment, pilots waiting beside it, both marks out, and a released
  // bin ten output-ready cycles after its release
  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      cover (hq_full && unreleased >= 4);
      cover (deltas >= 3);
      cover (mark_out_q == 2'b11);
      cover (released[0] && age_q[0] >= 10);
    end
  end

endmodule
