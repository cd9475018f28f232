// Second correlation S(d), the sum of M(d-n) M(d-n-CP/2) over CP/2 terms, kept as a
// running sum. The taps {M(d-CP/2), M(d-CP)} come from a shift-word delay line, and a tap
// not yet rewritten since the first beat reads as zero.
module mch_dcor_scorr (
    clk,
    rst_n,
    sc_restart,
    sc_cp_half,
    sc_in_valid,
    sc_in_first,
    sc_in_metric,
    sc_out_valid,
    sc_out_value
);

  `include "mch_all.vh"
  `include "mch_acq.vh"

  input wire clk;
  input wire rst_n;
  input wire sc_restart;
  input wire [MCH_CP_W-1:0] sc_cp_half;
  input wire sc_in_valid;
  input wire sc_in_first;
  input wire [MCH_MET_W-1:0] sc_in_metric;
  output wire sc_out_valid;
  output wire [MCH_ACQ_S_W-1:0] sc_out_value;

  localparam integer AlignDepth = 3;
  localparam integer ProdW = 2 * MCH_MET_W;
  localparam integer DiffW = MCH_ACQ_SPROD_W + 1;

  reg [MCH_CP_W-1:0] pos_q;
  reg [MCH_CP_W:0] count_q;
  reg [AlignDepth-1:0] first_align;
  reg [MCH_MET_W-1:0] metric_align[0:AlignDepth-1];
  reg [MCH_CP_W:0] count_align[0:AlignDepth-1];

  wire tap_valid;
  wire [MCH_ACQ_SC_ENTRY_W-1:0] tap_old;
  wire [MCH_ACQ_SC_ENTRY_W-1:0] tap_new;
  wire [MCH_MET_W-1:0] metric_s2;
  wire [MCH_CP_W:0] count_b;

  reg [3:0] valid_pipe;
  reg [2:0] first_pipe;
  reg [MCH_MET_W-1:0] metric_s3;
  reg [MCH_MET_W-1:0] half_s3;
  reg [MCH_MET_W-1:0] full_s3;
  // Only bits [35:16] of each product enter the sum.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ProdW-1:0] new_s4;
  reg [ProdW-1:0] old_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [DiffW-1:0] diff_s5;
  reg signed [MCH_ACQ_S_W-1:0] sum_s6;

  integer stage;

  // delay-line addressing, counted from the first beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q   <= {MCH_CP_W{1'b0}};
      count_q <= {(MCH_CP_W + 1) {1'b0}};
    end else if (sc_restart) begin
      pos_q   <= {MCH_CP_W{1'b0}};
      count_q <= {(MCH_CP_W + 1) {1'b0}};
    end else if (sc_in_valid) begin
      if (sc_in_first) begin
        pos_q   <= {{(MCH_CP_W - 1) {1'b0}}, 1'b1};
        count_q <= {{MCH_CP_W{1'b0}}, 1'b1};
      end else begin
        pos_q <= (pos_q == sc_cp_half - 1'b1) ? {MCH_CP_W{1'b0}} : pos_q + 1'b1;
        if (count_q < {sc_cp_half, 1'b0}) begin
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  mch_acq_pairram #(
      .ENTRY_W(MCH_ACQ_SC_ENTRY_W),
      .LANES(1),
      .DEPTH(MCH_ACQ_SC_DEPTH),
      .AW(MCH_ACQ_SC_AW)
  ) u_taps (
      .clk(clk),
      .rst_n(rst_n),
      .pr_restart(sc_restart),
      .pr_req_valid(sc_in_valid),
      .pr_req_addr(sc_in_first ? {MCH_ACQ_SC_AW{1'b0}} : pos_q[MCH_ACQ_SC_AW:1]),
      .pr_req_odd(sc_in_first ? 1'b0 : pos_q[0]),
      .pr_req_start(1'b0),
      // The line wraps after an odd entry, and a run ends only at a restart.
      .pr_req_last(1'b0),
      .pr_out_valid(tap_valid),
      .pr_out_old(tap_old),
      .pr_new(tap_new),
      .pr_scan_valid(1'b0),
      .pr_scan_addr({MCH_ACQ_SC_AW{1'b0}}),
      // The delay line is never scanned.
      /* verilator lint_off PINCONNECTEMPTY */
      .pr_scan_data(),
      .pr_idle()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // alignment with the delay line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_align <= {AlignDepth{1'b0}};
    end else begin
      first_align <= {first_align[AlignDepth-2:0], sc_in_valid & sc_in_first};
    end
  end

  always @(posedge clk) begin
    metric_align[0] <= sc_in_metric;
    count_align[0]  <= sc_in_first ? {(MCH_CP_W + 1) {1'b0}} : count_q;
    for (stage = 1; stage < AlignDepth; stage = stage + 1) begin
      metric_align[stage] <= metric_align[stage-1];
      count_align[stage]  <= count_align[stage-1];
    end
  end

  assign metric_s2 = metric_align[AlignDepth-1];
  assign count_b   = count_align[AlignDepth-1];
  assign tap_new   = {tap_old[MCH_MET_W-1:0], metric_s2};

  // products with gated taps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= 4'b0000;
      first_pipe <= 3'b000;
    end else if (sc_restart) begin
      valid_pipe <= 4'b0000;
      first_pipe <= 3'b000;
    end else begin
      valid_pipe <= {valid_pipe[2:0], tap_valid};
      first_pipe <= {first_pipe[1:0], tap_valid & first_align[AlignDepth-1]};
    end
  end

  always @(posedge clk) begin
    metric_s3 <= metric_s2;
    half_s3 <= (count_b >= {1'b0, sc_cp_half}) ? tap_old[MCH_MET_W-1:0] : {MCH_MET_W{1'b0}};
    full_s3 <= (count_b >= {sc_cp_half, 1'b0}) ? tap_old[MCH_ACQ_SC_ENTRY_W-1:MCH_MET_W] :
              {MCH_MET_W{1'b0}};
    new_s4 <= metric_s3 * half_s3;
    old_s4 <= half_s3 * full_s3;
    diff_s5 <= $signed(
        {1'b0, new_s4[ProdW-1:MCH_ACQ_MET_FRAC]}
    ) - $signed(
        {1'b0, old_s4[ProdW-1:MCH_ACQ_MET_FRAC]}
    );
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_s6 <= {MCH_ACQ_S_W{1'b0}};
    end else if (valid_pipe[2]) begin
      if (first_pipe[2]) begin
        sum_s6 <= {{(MCH_ACQ_S_W - DiffW) {diff_s5[DiffW-1]}}, diff_s5};
      end else begin
        sum_s6 <= sum_s6 + {{(MCH_ACQ_S_W - DiffW) {diff_s5[DiffW-1]}}, diff_s5};
      end
    end
  end

  assign sc_out_valid = valid_pipe[3];
  assign sc_out_value = sum_s6;

endmodule
