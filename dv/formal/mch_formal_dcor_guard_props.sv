// Double correlator arming guard for the prover, bound into mch_dcor
module mch_formal_dcor_guard_props (
    input wire clk,
    input wire rst_n,
    input wire [3:0] state,
    input wire arm_hit,
    input wire abort_hit,
    input wire pass_done,
    input wire div_start,
    input wire div_busy,
    input wire div_done,
    input wire div_ready,
    input wire dec_valid
);

  localparam [3:0] StIdle = 4'd0;
  localparam [3:0] StArm = 4'd1;
  localparam [3:0] StSetup = 4'd2;
  localparam [3:0] StWait = 4'd3;
  localparam [3:0] StStream = 4'd4;
  localparam [3:0] StPrep = 4'd5;
  localparam [3:0] StFinish = 4'd9;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  // ghosts: a pass end of the open window seen while it streams, a divide started by it since
  // the arming, and that divide finished
  reg stream_end_q;
  reg own_started_q;
  reg own_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_end_q <= 1'b0;
      own_started_q <= 1'b0;
      own_done_q <= 1'b0;
    end else begin
      stream_end_q <= pass_done && (state == StStream) && !arm_hit && !abort_hit;
      if (state == StArm) begin
        own_started_q <= 1'b0;
        own_done_q <= 1'b0;
      end else if (div_start) begin
        own_started_q <= stream_end_q;
        own_done_q <= 1'b0;
      end else if (div_done && own_started_q) begin
        own_done_q <= 1'b1;
      end
    end
  end

  wire window = (state != StIdle) && (state != StArm);
  wire early = (state == StSetup) || (state == StWait) || (state == StStream);

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
    if (rst_n && !init_q) begin
      // a divide starts only from a pass end of the open window while it streams
      if (div_start) begin
        assert (stream_end_q);
      end

      // an open window is marked ready only by its own finished divide
      if (window && div_ready) begin
        assert (own_done_q);
      end

      // the decision reports a finished quotient of the window's own divide
      if (dec_valid) begin
        assert (own_done_q && !div_busy && !div_start);
      end

`ifndef MCH_FORMAL_NO_LEMMAS
      // strengthening invariants
      assert (state <= StFinish);
      if (early) begin
        assert (!own_started_q && !own_done_q);
      end
      if (window && !own_started_q && !div_start) begin
        assert (!div_busy && !div_done && !div_ready);
      end
      if (div_start) begin
        assert (state == StPrep && !div_busy && !div_done && !div_ready);
      end
      if (window && own_started_q && !own_done_q) begin
        assert (!div_ready);
      end
      if (own_done_q) begin
        assert (own_started_q && !div_busy);
      end
`endif
    end
  end

endmodule
