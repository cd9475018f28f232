// Channel estimator output pass for the prover, bound into mch_chest_outp: every corrected bin
// taken and every terminator leaves exactly once, in order, and no later than the STAGES-th
// cycle with the output ready. Two taken bins carry marks in the low bits of chain 0's Y.
module mch_formal_outp_props #(
    parameter integer STAGES = 8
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
    input wire [STAGES-1:0] stage_valid,
    input wire [2*STAGES-1:0] stage_mark
);

  localparam integer COUNT_W = 4;
  localparam integer AGE_W = 4;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  wire take = cy_valid & cy_ready;
  wire leave = out_valid & out_ready;

  // marked bins: taken, out, and output-ready cycles since the take
  reg [1:0] mark_in_q;
  reg [1:0] mark_out_q;
  reg [AGE_W-1:0] age_q[0:1];
  integer b;
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_in_q <= 2'b00;
      mark_out_q <= 2'b00;
      age_q[0] <= {AGE_W{1'b0}};
      age_q[1] <= {AGE_W{1'b0}};
    end else begin
      if (take) begin
        mark_in_q <= mark_in_q | in_mark;
      end
      if (leave) begin
        mark_out_q <= mark_out_q | out_mark;
      end
      for (b = 0; b < 2; b = b + 1) begin
        if (take && in_mark[b]) begin
          age_q[b] <= {AGE_W{1'b0}};
        end else if (mark_in_q[b] && !mark_out_q[b] && out_ready && age_q[b] != {AGE_W{1'b1}}) begin
          age_q[b] <= age_q[b] + 1'b1;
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

  // beats in the pipeline
  reg [COUNT_W-1:0] in_flight;
  reg [COUNT_W-1:0] mark_at[0:1];
  reg [COUNT_W-1:0] mark_pos[0:1];

  always @(*) begin
    in_flight = {COUNT_W{1'b0}};
    for (s = 0; s < STAGES; s = s + 1) begin
      in_flight = in_flight + {{(COUNT_W - 1) {1'b0}}, stage_valid[s]};
    end
    for (b = 0; b < 2; b = b + 1) begin
      mark_at[b] = {COUNT_W{1'b0}};
      mark_pos[b] = {COUNT_W{1'b0}};
      for (s = 0; s < STAGES; s = s + 1) begin
        if (stage_valid[s] && stage_mark[2*s+b]) begin
          mark_at[b] = mark_at[b] + 1'b1;
          mark_pos[b] = s[COUNT_W-1:0];
        end
      end
    end
  end

  // entered minus left
  reg [COUNT_W-1:0] entered_q;
  reg [COUNT_W-1:0] left_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_q <= {COUNT_W{1'b0}};
      left_q <= {COUNT_W{1'b0}};
    end else begin
      entered_q <= entered_q + {{(COUNT_W - 1) {1'b0}}, take | term_ack};
      left_q <= left_q + {{(COUNT_W - 1) {1'b0}}, leave};
    end
  end

  wire [COUNT_W-1:0] held = entered_q - left_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!out_valid && !cy_ready && !term_ack);
    end
    if (rst_n && !init_q) begin
      // one item a cycle enters, and nothing is lost or made up on the way
      assert (!(take && term_ack));
      assert (held == in_flight);
      assert (out_valid == stage_valid[STAGES-1]);

      // a marked bin leaves once, only after it was taken, the first ahead of the second
      if (leave) begin
        assert ((out_mark & ~(mark_in_q & ~mark_out_q)) == 2'b00);
        if (out_mark[1]) begin
          assert (mark_out_q[0] || !mark_in_q[0]);
        end
      end
      assert ((mark_out_q & ~mark_in_q) == 2'b00);
      assert (!mark_in_q[1] || mark_in_q[0]);
      assert (!mark_out_q[1] || mark_out_q[0]);
      for (b = 0; b < 2; b = b + 1) begin
        assert (mark_at[b] == {{(COUNT_W - 1) {1'b0}}, mark_in_q[b] & ~mark_out_q[b]});
        // it leaves no later than the STAGES-th cycle with the output ready
        if (mark_in_q[b] && !mark_out_q[b]) begin
          assert (age_q[b] < STAGES);
          assert (age_q[b] <= mark_pos[b]);
        end
      end
      if (mark_at[0] != 0 && mark_at[1] != 0) begin
        assert (mark_pos[0] > mark_pos[1]);
      end
    end
  end

endmodule
