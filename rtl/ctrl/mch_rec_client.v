// Reader side of the controller's record store. A take event appends a per-burst copy to a small
// in-order queue; the copies are requested from the store in order, each is filled from the shared
// record bus when its response arrives, and the unit pops the oldest one when it is done with the
// burst. The unit chooses its fields with a continuous selection of the record bus (rec_fields).
module mch_rec_client (
    clk,
    rst_n,
    rec_take,
    rec_take_ctx,
    rec_req,
    rec_ctx,
    rec_grant,
    rec_valid,
    rec_fields,
    rec_ready,
    rec_head,
    rec_head_ctx,
    rec_pop,
    rec_full,
    rec_empty,
    rec_pending
);

  parameter integer DEPTH = 1;
  parameter integer FIELD_W = 8;

  `include "mch_all.vh"

  localparam integer AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CW = $clog2(DEPTH + 1);
  localparam integer LastIndex = DEPTH - 1;
  localparam [AW-1:0] LAST_INDEX = LastIndex[AW-1:0];
  localparam [CW-1:0] DEPTH_COUNT = DEPTH[CW-1:0];

  input wire clk;
  input wire rst_n;
  input wire rec_take;
  input wire [MCH_CTX_W-1:0] rec_take_ctx;
  output wire rec_req;
  output wire [MCH_CTX_W-1:0] rec_ctx;
  input wire rec_grant;
  input wire rec_valid;
  input wire [FIELD_W-1:0] rec_fields;
  output wire rec_ready;
  output wire [FIELD_W-1:0] rec_head;
  output wire [MCH_CTX_W-1:0] rec_head_ctx;
  input wire rec_pop;
  output wire rec_full;
  output wire rec_empty;
  output wire rec_pending;

  reg [MCH_CTX_W-1:0] ctx_q[0:DEPTH-1];
  reg [FIELD_W-1:0] fields_q[0:DEPTH-1];
  reg [AW-1:0] tail_q;
  reg [AW-1:0] ask_q;
  reg [AW-1:0] fill_q;
  reg [AW-1:0] head_q;
  reg [CW-1:0] asks_q;
  reg [CW-1:0] flight_q;
  reg [CW-1:0] filled_q;

  wire [CW-1:0] total = asks_q + flight_q + filled_q;

  function automatic [AW-1:0] next_index;
    input [AW-1:0] index;
    begin
      next_index = (index == LAST_INDEX) ? {AW{1'b0}} : index + 1'b1;
    end
  endfunction

  // copies
  always @(posedge clk) begin
    if (rec_take) begin
      ctx_q[tail_q] <= rec_take_ctx;
    end
    if (rec_valid) begin
      fields_q[fill_q] <= rec_fields;
    end
  end

  // pointers and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q   <= {AW{1'b0}};
      ask_q    <= {AW{1'b0}};
      fill_q   <= {AW{1'b0}};
      head_q   <= {AW{1'b0}};
      asks_q   <= {CW{1'b0}};
      flight_q <= {CW{1'b0}};
      filled_q <= {CW{1'b0}};
    end else begin
      if (rec_take) begin
        tail_q <= next_index(tail_q);
      end
      if (rec_grant) begin
        ask_q <= next_index(ask_q);
      end
      if (rec_valid) begin
        fill_q <= next_index(fill_q);
      end
      if (rec_pop) begin
        head_q <= next_index(head_q);
      end
      asks_q   <= asks_q + {{(CW - 1) {1'b0}}, rec_take} - {{(CW - 1) {1'b0}}, rec_grant};
      flight_q <= flight_q + {{(CW - 1) {1'b0}}, rec_grant} - {{(CW - 1) {1'b0}}, rec_valid};
      filled_q <= filled_q + {{(CW - 1) {1'b0}}, rec_valid} - {{(CW - 1) {1'b0}}, rec_pop};
    end
  end

  assign rec_req   = (asks_q != {CW{1'b0}});
  assign rec_ready = (filled_q != {CW{1'b0}});

  // The pointers never pass the last entry. Below a power of two (DEPTH = 1
  // included) the reads are guarded anyway, so that the index is provably
  // inside the arrays.
  generate
    if (DEPTH < (1 << AW)) begin : g_guard
      assign rec_ctx = (ask_q > LAST_INDEX) ? {MCH_CTX_W{1'b0}} : ctx_q[ask_q];
      assign rec_head = (head_q > LAST_INDEX) ? {FIELD_W{1'b0}} : fields_q[head_q];
      assign rec_head_ctx = (head_q > LAST_INDEX) ? {MCH_CTX_W{1'b0}} : ctx_q[head_q];
    end else begin : g_full
      assign rec_ctx = ctx_q[ask_q];
      assign rec_head = fields_q[head_q];
      assign rec_head_ctx = ctx_q[head_q];
    end
  endgenerate

  assign rec_full = (total == DEPTH_COUNT);
  assign rec_empty = (total == {CW{1'b0}});
  assign rec_pending = (asks_q != {CW{1'b0}}) | (flight_q != {CW{1'b0}});

endmodule
