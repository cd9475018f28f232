// Testbench model of the controller's record store port for unit testbenches.
// It grants one request per cycle, round robin, each cycle with probability +rec_grant_pct (100 by
// default), and early enough that no request waits past MCH_REC_WAIT_MAX cycles, and returns the record the
// slot held at the grant MCH_REC_LAT cycles later. Outside response cycles the data bus carries
// random bits (+rec_noise=0 holds it at zero), so a reader that samples it at the wrong time fails.
module mch_tb_rec_store #(
    parameter int READERS = 1,
    parameter int CTX_W = 6,
    parameter int REC_W = 881
) (
    input logic clk,
    input logic rst_n,
    input logic [READERS-1:0] rec_req,
    input logic [READERS*CTX_W-1:0] rec_ctx,
    output logic [READERS-1:0] rec_grant,
    output logic [READERS-1:0] rec_valid,
    output logic [REC_W-1:0] rec_data
);

  `include "mch_all.vh"

  initial begin
    if (CTX_W != MCH_CTX_W || REC_W != MCH_CTX_REC_W) $fatal(1, "record port model: widths differ from the includes");
  end

  // records, written by the testbench (write_record or direct assignment)
  logic [MCH_CTX_REC_W-1:0] records[MCH_CTX_NUM];

  int grant_pct = 100;
  bit noise = 1'b1;
  int grants = 0;
  int longest_wait = 0;

  initial begin
    if ($value$plusargs("rec_grant_pct=%d", grant_pct)) begin
    end
    if ($test$plusargs("rec_noise=0")) noise = 1'b0;
    foreach (records[i]) records[i] = '0;
  end

  task automatic write_record(input int slot, input logic [MCH_CTX_REC_W-1:0] record);
    records[slot] = record;
  endtask

  // arbitration
  // with every reader forced from this wait on, the round robin still serves each within the bound
  localparam int ForceWait = (MCH_REC_WAIT_MAX >= READERS) ? MCH_REC_WAIT_MAX - READERS + 1 : 0;

  logic allow_q;
  int pointer_q;
  int waited_q[READERS];

  always_comb begin
    rec_grant = '0;
    for (int step = 0; step < READERS; step++) begin
      int reader;
      reader = (pointer_q + step) % READERS;
      if (rec_grant == '0 && rec_req[reader] && rst_n && (allow_q || waited_q[reader] >= ForceWait)) begin
        rec_grant[reader] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allow_q <= 1'b1;
      pointer_q <= 0;
      foreach (waited_q[i]) waited_q[i] <= 0;
    end else begin
      allow_q <= ($urandom_range(99) < grant_pct);
      for (int reader = 0; reader < READERS; reader++) begin
        if (rec_grant[reader]) begin
          pointer_q <= (reader + 1) % READERS;
          if (waited_q[reader] > longest_wait) longest_wait = waited_q[reader];
          waited_q[reader] <= 0;
          grants++;
        end else if (rec_req[reader]) begin
          waited_q[reader] <= waited_q[reader] + 1;
        end
      end
    end
  end

  // requests hold their slot until granted
  for (genvar r = 0; r < READERS; r++) begin : g_hold
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_req[r] && !rec_grant[r] |=> rec_req[r] && $stable(rec_ctx[r*MCH_CTX_W+:MCH_CTX_W]))
    else $error("record port model: reader %0d dropped its request or changed its slot", r);
  end

  // responses
  logic [READERS-1:0] grant_pipe[MCH_REC_LAT];
  logic [MCH_CTX_REC_W-1:0] data_pipe[MCH_REC_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (grant_pipe[i]) grant_pipe[i] <= '0;
    end else begin
      grant_pipe[0] <= rec_grant;
      for (int i = 1; i < MCH_REC_LAT; i++) grant_pipe[i] <= grant_pipe[i-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int reader = 0; reader < READERS; reader++) begin
      if (rec_grant[reader]) data_pipe[0] <= records[rec_ctx[reader*MCH_CTX_W+:MCH_CTX_W]];
    end
    for (int i = 1; i < MCH_REC_LAT; i++) data_pipe[i] <= data_pipe[i-1];
  end

  function automatic logic [MCH_CTX_REC_W-1:0] noise_word();
    logic [MCH_CTX_REC_W-1:0] word;
    for (int i = 0; i < MCH_CTX_REC_W; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  assign rec_valid = grant_pipe[MCH_REC_LAT-1];

  logic [MCH_CTX_REC_W-1:0] noise_q;
  always_ff @(posedge clk) noise_q <= noise ? noise_word() : '0;

  always_comb begin
    rec_data = (|grant_pipe[MCH_REC_LAT-1]) ? data_pipe[MCH_REC_LAT-1] : noise_q;
  end

endmodule
