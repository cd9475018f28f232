// Record store client against the port model: random takes and pops at several depths, every
// copy checked against the record its slot held when it was asked for.
module tb_rec_client;

  `include "mch_all.vh"

  localparam integer Readers = 3;
  localparam integer FieldW = 40;
  localparam integer Takes = 400;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;

  logic [Readers-1:0] take;
  logic [Readers*MCH_CTX_W-1:0] take_ctx;
  logic [Readers-1:0] req;
  logic [Readers*MCH_CTX_W-1:0] req_ctx;
  logic [Readers-1:0] grant;
  logic [Readers-1:0] valid;
  logic [MCH_CTX_REC_W-1:0] data;
  logic [Readers-1:0] ready;
  logic [Readers*FieldW-1:0] head;
  logic [Readers*MCH_CTX_W-1:0] head_ctx;
  logic [Readers-1:0] pop;
  logic [Readers-1:0] full;
  logic [Readers-1:0] empty;
  logic [Readers-1:0] pending;

  mch_tb_rec_store #(
      .READERS(Readers),
      .CTX_W(MCH_CTX_W),
      .REC_W(MCH_CTX_REC_W)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .rec_req(req),
      .rec_ctx(req_ctx),
      .rec_grant(grant),
      .rec_valid(valid),
      .rec_data(data)
  );

  // depths 1, 2 and 4, each reader taking a different slice of the record
  for (genvar r = 0; r < Readers; r++) begin : g_client
    localparam integer Depth = (r == 0) ? 1 : ((r == 1) ? 2 : 4);
    mch_rec_client #(
        .DEPTH(Depth),
        .FIELD_W(FieldW)
    ) u_client (
        .clk(clk),
        .rst_n(rst_n),
        .rec_take(take[r]),
        .rec_take_ctx(take_ctx[r*MCH_CTX_W+:MCH_CTX_W]),
        .rec_req(req[r]),
        .rec_ctx(req_ctx[r*MCH_CTX_W+:MCH_CTX_W]),
        .rec_grant(grant[r]),
        .rec_valid(valid[r]),
        .rec_fields(data[r*300+:FieldW]),
        .rec_ready(ready[r]),
        .rec_head(head[r*FieldW+:FieldW]),
        .rec_head_ctx(head_ctx[r*MCH_CTX_W+:MCH_CTX_W]),
        .rec_pop(pop[r]),
        .rec_full(full[r]),
        .rec_empty(empty[r]),
        .rec_pending(pending[r])
    );
  end

  int errors = 0;
  int checked = 0;
  int cycle = 0;
  int taken[Readers];
  logic [FieldW-1:0] expect_q[Readers][$];
  logic [MCH_CTX_W-1:0] expect_ctx_q[Readers][$];

  always @(posedge clk) cycle <= cycle + 1;

  // Each record word is rewritten between requests, so a copy that came from the wrong cycle shows.
  initial begin
    foreach (taken[r]) taken[r] = 0;
    take = '0;
    pop = '0;
    take_ctx = '0;
    for (int slot = 0; slot < MCH_CTX_NUM; slot++) begin
      logic [MCH_CTX_REC_W-1:0] word;
      for (int i = 0; i < MCH_CTX_REC_W; i += 32) word[i+:32] = $urandom;
      u_store.write_record(slot, word);
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    forever begin
      @(negedge clk);
      take = '0;
      pop = '0;
      if (cycle >= 40000 || (taken[0] >= Takes && taken[1] >= Takes && taken[2] >= Takes && (&empty))) break;
      for (int r = 0; r < Readers; r++) begin
        if (ready[r] && $urandom_range(3) == 0) begin
          if (head[r*FieldW+:FieldW] !== expect_q[r][0] || head_ctx[r*MCH_CTX_W+:MCH_CTX_W] !== expect_ctx_q[r][0]) begin
            errors++;
            $display("TEST FAILED: reader %0d copy 0x%h slot %0d, expected 0x%h slot %0d", r,
                     head[r*FieldW+:FieldW], head_ctx[r*MCH_CTX_W+:MCH_CTX_W], expect_q[r][0], expect_ctx_q[r][0]);
          end
          checked++;
          void'(expect_q[r].pop_front());
          void'(expect_ctx_q[r].pop_front());
          pop[r] = 1'b1;
        end
        if (taken[r] < Takes && (!full[r] || pop[r]) && $urandom_range(2) == 0) begin
          int slot;
          logic [MCH_CTX_REC_W-1:0] word;
          slot = $urandom_range(MCH_CTX_NUM - 1);
          // the slot's record as the store will return it
          word = u_store.records[slot];
          take[r] = 1'b1;
          take_ctx[r*MCH_CTX_W+:MCH_CTX_W] = slot[MCH_CTX_W-1:0];
          expect_q[r].push_back(word[r*300+:FieldW]);
          expect_ctx_q[r].push_back(slot[MCH_CTX_W-1:0]);
          taken[r]++;
        end
      end
    end
    @(negedge clk);
    take = '0;
    pop = '0;
    repeat (20) @(negedge clk);
    if (checked != Readers * Takes) begin
      errors++;
      $display("TEST FAILED: %0d copies checked, expected %0d", checked, Readers * Takes);
    end
    if (u_store.longest_wait > MCH_REC_WAIT_MAX) begin
      errors++;
      $display("TEST FAILED: a request waited %0d cycles", u_store.longest_wait);
    end
    $display("%0d copies checked, %0d grants, longest wait %0d", checked, u_store.grants, u_store.longest_wait);
    if (errors == 0) $display("TEST PASSED rec_client");
    $finish;
  end

endmodule
