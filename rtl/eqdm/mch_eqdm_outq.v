// Output queue of the last stage: items leave the free-running pipeline into this queue, and
// the framer may push a new item only while every item in flight is sure to find room here.
// The output ready therefore reaches no input ready combinationally. Silent items carry a
// done pulse without a beat.
module mch_eqdm_outq (
    clk,
    rst_n,
    oq_enter,
    oq_credit,
    oq_push,
    oq_kind,
    oq_data,
    oq_user,
    oq_last,
    oq_done,
    oq_ctx,
    oq_nsym,
    m_tdata,
    m_tvalid,
    m_tready,
    m_tlast,
    m_tuser,
    done_valid,
    done_ctx,
    done_nsym
);

  parameter integer DATA_W = 48;
  parameter integer DEPTH = 32;
  parameter integer AW = 5;

  `include "mch_all.vh"
  `include "mch_eqdm.vh"

  input wire clk;
  input wire rst_n;
  input wire oq_enter;
  output wire oq_credit;
  input wire oq_push;
  input wire [MCH_EQ_ITEM_W-1:0] oq_kind;
  input wire [DATA_W-1:0] oq_data;
  input wire [MCH_EQ_USER_W-1:0] oq_user;
  input wire oq_last;
  input wire oq_done;
  input wire [MCH_CTX_W-1:0] oq_ctx;
  input wire [MCH_SYM_W-1:0] oq_nsym;
  output wire [DATA_W-1:0] m_tdata;
  output wire m_tvalid;
  input wire m_tready;
  output wire m_tlast;
  output wire [MCH_OUT_USER_W-1:0] m_tuser;
  output reg done_valid;
  output reg [MCH_CTX_W-1:0] done_ctx;
  output reg [MCH_SYM_W-1:0] done_nsym;

  localparam integer ENTRY_W = MCH_EQ_ITEM_W + DATA_W + MCH_EQ_USER_W + 2 + MCH_CTX_W + MCH_SYM_W;
  localparam integer CREDIT_ITEMS = DEPTH - 2;
  localparam [AW:0] CREDIT_LIMIT = CREDIT_ITEMS[AW:0];

  reg [AW:0] flight_count_q;
  wire [ENTRY_W-1:0] head;
  wire head_empty;
  wire pop;
  wire [MCH_EQ_ITEM_W-1:0] head_kind;
  wire [DATA_W-1:0] head_data;
  wire [MCH_EQ_USER_W-1:0] head_user;
  wire head_last;
  wire head_done;
  wire [MCH_CTX_W-1:0] head_ctx;
  wire [MCH_SYM_W-1:0] head_nsym;
  // the queue holds every item in flight, so its own count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mch_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH),
      .AW(AW)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(oq_push),
      .fifo_in({oq_kind, oq_data, oq_user, oq_last, oq_done, oq_ctx, oq_nsym}),
      .fifo_pop(pop),
      .fifo_out(head),
      .fifo_empty(head_empty),
      .fifo_count(queue_count)
  );

  assign {head_kind, head_data, head_user, head_last, head_done, head_ctx, head_nsym} = head;

  // items in the pipeline or the queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_count_q <= {(AW + 1) {1'b0}};
    end else begin
      flight_count_q <= flight_count_q + {{AW{1'b0}}, oq_enter} - {{AW{1'b0}}, pop};
    end
  end

  assign oq_credit = (flight_count_q <= CREDIT_LIMIT);

  // a silent item leaves at once, a beat when it is taken
  assign m_tvalid = ~head_empty & (head_kind != MCH_EQ_ITEM_SILENT);
  assign pop = ~head_empty & ((head_kind == MCH_EQ_ITEM_SILENT) | m_tready);
  assign m_tdata = head_data;

  // The queue's storage is not reset, so the sideband is gated to keep it known while empty.
  assign m_tlast = head_last & m_tvalid;
  assign m_tuser = {
    {(MCH_OUT_USER_W - 4) {1'b0}},
    (head_kind == MCH_EQ_ITEM_HEADER) & m_tvalid,
    (head_kind == MCH_EQ_ITEM_TERM) & m_tvalid,
    head_user[1] & m_tvalid,
    head_user[0] & m_tvalid
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done_ctx   <= {MCH_CTX_W{1'b0}};
      done_nsym  <= {MCH_SYM_W{1'b0}};
    end else begin
      done_valid <= pop & head_done;
      done_ctx   <= head_ctx;
      done_nsym  <= head_nsym;
    end
  end

endmodule
