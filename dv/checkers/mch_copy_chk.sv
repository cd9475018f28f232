// Bound checker of register copies that must hold the value of their first copy
module mch_copy_chk (
    clk,
    rst_n,
    copy_load,
    copy_data
);

  parameter integer WIDTH = 1;
  parameter integer COPIES = 2;

  input wire clk;
  input wire rst_n;
  input wire copy_load;
  input wire [COPIES*WIDTH-1:0] copy_data;

  // The copies are not reset, so they agree only once they have been loaded. They take the
  // same source, so an unknown bit must be unknown in every copy.
  reg loaded_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (copy_load) begin
      loaded_q <= 1'b1;
    end
  end

  // every copy equals the first
  assert property (@(posedge clk) disable iff (!rst_n)
    loaded_q |-> copy_data === {COPIES{copy_data[WIDTH-1:0]}});

endmodule
