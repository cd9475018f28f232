// Bound checker of a record store client: queue use, one response per grant, request order
module mch_rec_client_chk #(
    parameter int DEPTH = 1,
    parameter int CTX_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic rec_take,
    input logic rec_req,
    input logic [CTX_W-1:0] rec_ctx,
    input logic rec_grant,
    input logic rec_valid,
    input logic rec_ready,
    input logic rec_pop,
    input logic rec_full
);

  // grants not yet answered, by age
  logic [2:0] grant_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_age <= '0;
    end else begin
      grant_age <= {grant_age[1:0], rec_grant};
    end
  end

  // a take needs room, unless the oldest copy leaves in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n) rec_take && rec_full |-> rec_pop)
  else $error("record client: take on a full queue");

  // a pop needs a filled copy
  assert property (@(posedge clk) disable iff (!rst_n) rec_pop |-> rec_ready)
  else $error("record client: pop without a copy");

  // a grant only answers a request, and the request holds its slot until then
  assert property (@(posedge clk) disable iff (!rst_n) rec_grant |-> rec_req)
  else $error("record client: grant without a request");
  assert property (@(posedge clk) disable iff (!rst_n) rec_req && !rec_grant |=> rec_req && $stable(rec_ctx))
  else $error("record client: request dropped or its slot changed before the grant");

  // exactly one response per grant, three cycles after it
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid == grant_age[2])
  else $error("record client: response not three cycles after its grant");

endmodule
