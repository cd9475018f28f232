// Snapshot port rate for the prover, bound into mch_chest_pass: with the output pass's writes
// within their own rate and each slot of the pass's snapshot queue loaded at most once in 8
// cycles, the port writes at most (5 L + 23) / 8 entries in any L cycles, and no queued snapshot
// is overwritten
module mch_formal_chest_snap_props (
    clk,
    rst_n,
    arrive,
    queue,
    block,
    pass_valid
);

  localparam integer Slots = 4;
  localparam integer SlotGap = 8;
  localparam integer OutpMost = 14;
  localparam integer RateMost = 23;

  input wire clk;
  input wire rst_n;
  input wire [Slots-1:0] arrive;
  input wire [Slots-1:0] queue;
  input wire block;
  input wire pass_valid;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ghost: the output pass writes in the cycle after its block, the port's and the output pass's
  // write credit (8 per write, less 5 and 1 a cycle, never below 0), and the cycles since each
  // slot was loaded (saturating at 8)
  reg outp_q;
  reg [5:0] rate_q;
  reg [4:0] outp_rate_q;
  reg [3:0] gap_q[0:Slots-1];
  integer i;

  wire write_now = pass_valid | outp_q;
  wire [6:0] rate_sum = {1'b0, rate_q} + (write_now ? 7'd8 : 7'd0);
  wire [5:0] rate_next = (rate_sum >= 7'd5) ? rate_sum[5:0] - 6'd5 : 6'd0;
  wire [5:0] outp_sum = {1'b0, outp_rate_q} + (outp_q ? 6'd8 : 6'd0);
  wire [4:0] outp_next = (outp_sum >= 6'd1) ? outp_sum[4:0] - 5'd1 : 5'd0;
  wire [5:0] outp_ahead = {1'b0, outp_next} + (block ? 6'd7 : 6'd0);

  // the slot the queue sends from this cycle
  reg [Slots-1:0] taken;

  always @(*) begin
    taken = {Slots{1'b0}};
    if (!block) begin
      if (queue[0]) taken[0] = 1'b1;
      else if (queue[1]) taken[1] = 1'b1;
      else if (queue[2]) taken[2] = 1'b1;
      else if (queue[3]) taken[3] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outp_q <= 1'b0;
      rate_q <= 6'd0;
      outp_rate_q <= 5'd0;
      for (i = 0; i < Slots; i = i + 1) begin
        gap_q[i] <= SlotGap;
      end
    end else begin
      outp_q <= block;
      rate_q <= rate_next;
      outp_rate_q <= outp_next;
      for (i = 0; i < Slots; i = i + 1) begin
        if (arrive[i]) begin
          gap_q[i] <= 4'd1;
        end else if (gap_q[i] < SlotGap) begin
          gap_q[i] <= gap_q[i] + 4'd1;
        end
      end
    end
  end

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end

    // the output pass's rate (at most (L + 14) / 8 writes in any L cycles), and at most one load
    // of a slot in any 8 cycles
    assume (outp_ahead <= OutpMost);
    for (i = 0; i < Slots; i = i + 1) begin
      if (arrive[i]) begin
        assume (gap_q[i] >= SlotGap);
      end
    end

    if (rst_n && !init_q) begin
      // the port's rate, and no snapshot overwritten in its slot
      assert (rate_q <= RateMost);
      for (i = 0; i < Slots; i = i + 1) begin
        if (arrive[i]) begin
          assert (!queue[i] || taken[i]);
        end
      end

      // the bound is reached
      cover (rate_q == RateMost);
    end
  end

endmodule
