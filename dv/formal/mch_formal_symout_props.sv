// Last-stage properties for the prover, bound into mch_symout: every data bin that is taken
// leaves exactly once and in order, every burst gets exactly one done pulse and in order, and all
// of it happens within DRAIN cycles once the input is quiet and the output ready. Two taken beats
// of free choice carry marks in their payload, and two burst ends carry marks in their context,
// so order is checked on marks alone and no count of bins or bursts is needed.
module mch_formal_symout_props #(
    parameter integer CLASS_W = 2,
    parameter integer USER_W = 8,
    parameter integer DRAIN = 12
) (
    input wire clk,
    input wire rst_n,
    input wire sym_in_valid,
    input wire sym_in_ready,
    input wire [CLASS_W-1:0] sym_in_class,
    input wire sym_in_last,
    input wire tag_last,
    input wire tag_bad,
    input wire [1:0] in_mark,
    input wire [1:0] end_mark,
    input wire chain0_enabled,
    input wire m_sym_tvalid,
    input wire m_sym_tready,
    input wire [USER_W-1:0] m_sym_tuser,
    input wire [1:0] out_mark,
    input wire sym_done_valid,
    input wire [1:0] done_mark
);

  localparam integer QUIET_W = 5;
  localparam [CLASS_W-1:0] ClassData = 1;
  localparam integer UserTerminator = 2;
  localparam integer UserHeader = 3;
  localparam [QUIET_W-1:0] Drain = DRAIN;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire take = sym_in_valid & sym_in_ready;
  wire data_take = take & (sym_in_class == ClassData) & ~tag_bad;
  wire end_take = take & (tag_bad | (sym_in_last & tag_last));
  wire beat_out = m_sym_tvalid & m_sym_tready;
  wire data_out = beat_out & ~m_sym_tuser[UserHeader] & ~m_sym_tuser[UserTerminator];

  // marked beats and bursts: taken, taken as a data bin, held back, out, done
  reg [1:0] mark_in_q;
  reg [1:0] mark_data_q;
  reg [1:0] mark_held_q;
  reg [1:0] mark_out_q;
  reg [1:0] end_in_q;
  reg [1:0] end_done_q;
  reg [QUIET_W-1:0] quiet_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_in_q <= 2'b00;
      mark_data_q <= 2'b00;
      mark_held_q <= 2'b00;
      mark_out_q <= 2'b00;
      end_in_q <= 2'b00;
      end_done_q <= 2'b00;
      quiet_q <= {QUIET_W{1'b0}};
    end else begin
      if (take) begin
        mark_in_q <= mark_in_q | in_mark;
        mark_data_q <= mark_data_q | (in_mark & {2{data_take}});
      end
      if (end_take) begin
        mark_held_q <= 2'b00;
        end_in_q <= end_in_q | end_mark;
      end else if (data_take) begin
        mark_held_q <= in_mark;
      end
      if (data_out) begin
        mark_out_q <= mark_out_q | out_mark;
      end
      if (sym_done_valid) begin
        end_done_q <= end_done_q | done_mark;
      end
      if (take || !m_sym_tready) begin
        quiet_q <= {QUIET_W{1'b0}};
      end else if (quiet_q != Drain) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  // environment: reset first; each mark on at most one taken beat or burst end, the second after
  // the first; chain 0 enabled
  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (take) begin
      assume (in_mark != 2'b11);
      assume (!(in_mark[0] && mark_in_q[0]));
      assume (!(in_mark[1] && (mark_in_q[1] || !mark_in_q[0])));
    end
    if (end_take) begin
      assume (end_mark != 2'b11);
      assume (!(end_mark[0] && end_in_q[0]));
      assume (!(end_mark[1] && (end_in_q[1] || !end_in_q[0])));
    end else if (take) begin
      assume (end_mark == 2'b00);
    end
    assume (chain0_enabled);
  end

  always @(posedge clk) begin
    // nothing leaves in reset (an internal ready is free of the reset, so the input side is the
    // upstream unit's rule)
    if (!rst_n) begin
      assert (!m_sym_tvalid && !sym_done_valid);
    end

    if (rst_n && !init_q) begin
      // a marked beat leaves once, only if it was taken as a data bin, the second never ahead of
      // the first when both are data bins
      if (data_out) begin
        assert ((out_mark & ~(mark_data_q & ~mark_out_q)) == 2'b00);
        if (out_mark[1]) begin
          assert (mark_out_q[0] || !mark_data_q[0]);
        end
      end

      // a marked burst is done once, only after its end was taken, the second never ahead of
      // the first
      if (sym_done_valid) begin
        assert ((done_mark & ~(end_in_q & ~end_done_q)) == 2'b00);
        if (done_mark[1]) begin
          assert (end_done_q[0]);
        end
      end

      // nothing lost: a quiet input and a ready output drain everything but the held bin
      if (quiet_q == Drain) begin
        assert ((mark_data_q & ~mark_out_q) == mark_held_q);
        assert (end_done_q == end_in_q);
        assert (!m_sym_tvalid);
      end
    end
  end

endmodule
