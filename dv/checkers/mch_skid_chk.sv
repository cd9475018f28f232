// Bound checker of the skid stage: handshakes, reset, occupancy, order and stability
module mch_skid_chk #(
    parameter int WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic skid_in_valid,
    input logic skid_in_ready,
    input logic [WIDTH-1:0] skid_in_data,
    input logic skid_out_valid,
    input logic skid_out_ready,
    input logic [WIDTH-1:0] skid_out_data,
    input logic spare_valid
);

  wire in_take = skid_in_valid & skid_in_ready;
  wire out_take = skid_out_valid & skid_out_ready;

  // reference queue of the beats held
  logic [WIDTH-1:0] model_q[0:1];
  logic [1:0] model_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      case ({
        in_take, out_take
      })
        2'b10: begin
          model_q[model_count[0]] <= skid_in_data;
          model_count <= model_count + 1'b1;
        end
        2'b01: begin
          model_q[0] <= model_q[1];
          model_count <= model_count - 1'b1;
        end
        2'b11: begin
          if (model_count == 2'd1) begin
            model_q[0] <= skid_in_data;
          end else begin
            model_q[0] <= model_q[1];
            model_q[1] <= skid_in_data;
          end
        end
        default: ;
      endcase
    end
  end

  // The flops take reset only at a clock edge or a falling rst_n, so a reset held low from time
  // zero is in effect from the first edge on, and the reset check starts there.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_applied |-> !skid_in_ready && !skid_out_valid);

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_count <= 2'd2 && model_count == 2'(skid_out_valid) + 2'(spare_valid));

  a_ready_means_room :
  assert property (@(posedge clk) disable iff (!rst_n) skid_in_ready |-> model_count < 2'd2);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) skid_out_valid |-> skid_out_data == model_q[0]);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_out_valid && !skid_out_ready |=> skid_out_valid && $stable(skid_out_data));

  a_flow_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !skid_out_valid && !spare_valid |-> skid_in_ready);

  c_full : cover property (@(posedge clk) disable iff (!rst_n) model_count == 2'd2);

endmodule
