// Reorder buffer bank ownership and output FIFO bound for the prover, bound into mch_reorder
module mch_formal_reorder_props #(
    parameter integer BANKS = 3,
    parameter integer BANK_W = 2,
    parameter integer FIFO_AW = 3,
    parameter integer FIFO_DEPTH = 8,
    parameter integer RD_LAT = 3
) (
    input wire clk,
    input wire rst_n,
    input wire [2*BANKS-1:0] bank_state,
    input wire wr_open,
    input wire [BANK_W-1:0] wr_bank_q,
    input wire wr_store_q,
    input wire [BANK_W-1:0] wr_slot_q,
    input wire rd_issue,
    input wire rd_bad_q,
    input wire rd_start,
    input wire [BANK_W-1:0] rd_bank_q,
    input wire [RD_LAT-1:0] pipe_valid_q,
    input wire [FIFO_AW:0] fifo_wr_q,
    input wire [FIFO_AW:0] fifo_rd_q,
    input wire [FIFO_AW:0] fifo_used_q
);

  localparam [1:0] FREE = 2'd0;
  localparam [1:0] WRITING = 2'd1;
  localparam [1:0] FULL = 2'd2;

  reg init_q = 1'b1;
  integer b;
  integer i;
  reg [FIFO_AW:0] in_pipe;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    in_pipe = {(FIFO_AW + 1) {1'b0}};
    for (i = 0; i < RD_LAT; i = i + 1) begin
      in_pipe = in_pipe + {{FIFO_AW{1'b0}}, pipe_valid_q[i]};
    end
  end

  wire [FIFO_AW:0] fifo_fill = fifo_wr_q - fifo_rd_q;

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        // written only while WRITING, read only when FULL
        if (wr_store_q && wr_slot_q == b) begin
          assert (bank_state[2*b+:2] == WRITING);
        end
        if (rd_issue && !rd_bad_q && rd_bank_q == b) begin
          assert (bank_state[2*b+:2] == FULL);
        end
        if (wr_open && wr_bank_q == b) begin
          assert (bank_state[2*b+:2] == FREE);
        end
        assert (bank_state[2*b+:2] != 2'd3);
      end
      if (rd_start) begin
        assert (bank_state[2*rd_bank_q+:2] == FULL);
      end

      // every read in flight has its FIFO entry reserved
      assert (fifo_used_q == fifo_fill + in_pipe);
      assert (fifo_used_q <= FIFO_DEPTH);
    end
  end

endmodule
