// Delay line of DEPTH register stages; control lines are reset, data lines are not.
module mch_eqdm_delay (
    clk,
    rst_n,
    dly_in,
    dly_out
);

  parameter integer WIDTH = 8;
  parameter integer DEPTH = 1;
  parameter integer RESET = 0;

  input wire clk;
  // data lines (RESET = 0) have no reset
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [WIDTH-1:0] dly_in;
  output wire [WIDTH-1:0] dly_out;

  reg [WIDTH-1:0] dly_stage[0:DEPTH-1];

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_stage
      if (RESET != 0) begin : g_reset
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            dly_stage[i] <= {WIDTH{1'b0}};
          end else begin
            dly_stage[i] <= (i == 0) ? dly_in : dly_stage[(i==0)?0 : i-1];
          end
        end
      end else begin : g_plain
        always @(posedge clk) begin
          dly_stage[i] <= (i == 0) ? dly_in : dly_stage[(i==0)?0 : i-1];
        end
      end
    end
  endgenerate

  assign dly_out = dly_stage[DEPTH-1];

endmodule
