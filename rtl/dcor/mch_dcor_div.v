// Bit-serial restoring divider for the reported peak: floor(dividend / divisor), limited to
// 16 bits. One quotient bit per cycle, done 33 cycles after the start. A flush stops a divide
// in progress without a done pulse.
module mch_dcor_div (
    clk,
    rst_n,
    div_flush,
    div_start,
    div_dividend,
    div_divisor,
    div_done,
    div_quotient
);

  `include "mch_all.vh"
  `include "mch_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire div_flush;
  input wire div_start;
  input wire [MCH_ACQ_T_W-1:0] div_dividend;
  input wire [MCH_ACQ_DIV_W-1:0] div_divisor;
  output wire div_done;
  output wire [MCH_PEAK_W-1:0] div_quotient;

  localparam integer CountW = 6;
  localparam [CountW-1:0] LastStep = 6'd31;

  reg busy_q;
  reg done_q;
  reg [CountW-1:0] count_q;
  reg [MCH_ACQ_DIV_W:0] rem_q;
  reg [MCH_ACQ_T_W-1:0] quot_q;
  reg [MCH_ACQ_DIV_W-1:0] divisor_q;

  wire [MCH_ACQ_DIV_W+1:0] trial;

  assign trial = {rem_q, quot_q[MCH_ACQ_T_W-1]} - {2'b00, divisor_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      count_q <= {CountW{1'b0}};
      rem_q <= {(MCH_ACQ_DIV_W + 1) {1'b0}};
      quot_q <= {MCH_ACQ_T_W{1'b0}};
      divisor_q <= {MCH_ACQ_DIV_W{1'b0}};
    end else if (div_flush) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else if (div_start) begin
      busy_q <= 1'b1;
      done_q <= 1'b0;
      count_q <= {CountW{1'b0}};
      rem_q <= {(MCH_ACQ_DIV_W + 1) {1'b0}};
      quot_q <= div_dividend;
      divisor_q <= div_divisor;
    end else if (busy_q) begin
      if (trial[MCH_ACQ_DIV_W+1]) begin
        rem_q  <= {rem_q[MCH_ACQ_DIV_W-1:0], quot_q[MCH_ACQ_T_W-1]};
        quot_q <= {quot_q[MCH_ACQ_T_W-2:0], 1'b0};
      end else begin
        rem_q  <= trial[MCH_ACQ_DIV_W:0];
        quot_q <= {quot_q[MCH_ACQ_T_W-2:0], 1'b1};
      end
      count_q <= count_q + 1'b1;
      if (count_q == LastStep) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end else begin
      done_q <= 1'b0;
    end
  end

  assign div_done = done_q;
  assign div_quotient = (|quot_q[MCH_ACQ_T_W-1:MCH_PEAK_W]) ? {MCH_PEAK_W{1'b1}} :
                        quot_q[MCH_PEAK_W-1:0];

endmodule
