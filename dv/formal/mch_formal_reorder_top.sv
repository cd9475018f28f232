// Reorder buffer harness: numbered FFT windows in, a free walker and credits, symbol order and
// bins out
module mch_formal_reorder_top (
    clk,
    rst_n,
    in_present,
    in_others_ready,
    in_kind,
    in_ctx,
    in_bad,
    in_last_sym,
    in_big,
    in_bin,
    reo_g_valid,
    reo_g_ctx,
    reo_g,
    walk_want,
    walk_bin,
    walk_end,
    credit_want,
    reo_out_ready
);

  `include "mch_all.vh"
  `include "mch_fft.vh"

  localparam integer DATA_W = MCH_CHAINS * MCH_CPLX_W;
  localparam integer SEQ_W = 4;

  input wire clk;
  input wire rst_n;
  input wire in_present;
  input wire in_others_ready;
  input wire [MCH_KIND_W-1:0] in_kind;
  input wire [MCH_CTX_W-1:0] in_ctx;
  input wire in_bad;
  input wire in_last_sym;
  input wire in_big;
  input wire [2:0] in_bin;
  input wire reo_g_valid;
  input wire [MCH_CTX_W-1:0] reo_g_ctx;
  input wire [MCH_G_W-1:0] reo_g;
  input wire walk_want;
  input wire [2:0] walk_bin;
  input wire walk_end;
  input wire credit_want;
  input wire reo_out_ready;

  reg init_q = 1'b1;

  always @(posedge clk) begin
    init_q <= 1'b0;
  end

  always @(*) begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // window former
  reg [2:0] beat_q;
  reg [MCH_TAG_W-1:0] tag_q;
  reg [SEQ_W-1:0] in_seq_q;
  reg [MCH_TAG_W-1:0] fresh_tag;
  wire in_first = (beat_q == 3'd0);
  wire [MCH_TAG_W-1:0] in_tag = in_first ? fresh_tag : tag_q;
  wire [2:0] in_mask = in_tag[MCH_TAG_NLOG2_LSB] ? 3'd7 : 3'd3;
  wire in_last = (beat_q == in_mask);
  wire reo_in_ready;
  wire reo_in_take = in_present & in_others_ready & reo_in_ready;
  wire in_data = (in_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA);

  always @(*) begin
    fresh_tag = {MCH_TAG_W{1'b0}};
    fresh_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W] = in_ctx;
    fresh_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] = in_kind;
    fresh_tag[MCH_TAG_SYM_LSB+:SEQ_W] = in_seq_q;
    fresh_tag[MCH_TAG_LAST_BIT] = in_last_sym;
    fresh_tag[MCH_TAG_BAD_BIT] = in_bad;
    fresh_tag[MCH_TAG_NLOG2_LSB+:MCH_NLOG2_W] = in_big ? 4'd3 : 4'd2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q   <= 3'd0;
      in_seq_q <= {SEQ_W{1'b0}};
    end else if (reo_in_take) begin
      beat_q <= in_last ? 3'd0 : beat_q + 1'b1;
      if (in_first && in_data) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (reo_in_take && in_first) begin
      tag_q <= fresh_tag;
    end
  end

  // unit
  wire reo_out_valid;
  wire [DATA_W-1:0] reo_out_data;
  wire [MCH_BIN_W-1:0] reo_out_bin;
  wire reo_out_first;
  wire reo_out_last;
  wire [MCH_TAG_W-1:0] reo_out_tag;
  wire reo_head_valid;
  wire [MCH_TAG_W-1:0] reo_head_tag;
  wire [DATA_W-1:0] reo_walk_data;

  // tracking: walks only the complete record at the head, and sends a credit only for a good
  // record it has popped
  wire walk_valid = walk_want & reo_head_valid & ~reo_head_tag[MCH_TAG_BAD_BIT];
  wire walk_pop = walk_end & reo_head_valid;
  reg [3:0] owed_q;
  wire credit = credit_want & (owed_q != 4'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 4'd0;
    end else begin
      owed_q <= owed_q + {3'd0, walk_pop & ~reo_head_tag[MCH_TAG_BAD_BIT]} - {3'd0, credit};
    end
  end

  mch_reorder u_reorder (
      .clk(clk),
      .rst_n(rst_n),
      .reo_in_take(reo_in_take),
      .reo_in_ready(reo_in_ready),
      .reo_in_data({DATA_W{1'b0}}),
      .reo_in_bin({{(MCH_BIN_W - 3) {1'b0}}, in_bin & in_mask}),
      .reo_in_first(in_first),
      .reo_in_last(in_last),
      .reo_in_tag(in_tag),
      .reo_g_valid(reo_g_valid),
      .reo_g_ctx(reo_g_ctx),
      .reo_g(reo_g),
      .reo_head_valid(reo_head_valid),
      .reo_head_tag(reo_head_tag),
      .reo_walk_valid(walk_valid),
      .reo_walk_bin({{(MCH_BIN_W - 3) {1'b0}}, walk_bin}),
      .reo_walk_pop(walk_pop),
      .reo_walk_data(reo_walk_data),
      .reo_credit(credit),
      .reo_out_valid(reo_out_valid),
      .reo_out_ready(reo_out_ready),
      .reo_out_data(reo_out_data),
      .reo_out_bin(reo_out_bin),
      .reo_out_first(reo_out_first),
      .reo_out_last(reo_out_last),
      .reo_out_tag(reo_out_tag)
  );

  // output order
  reg [SEQ_W-1:0] out_seq_q;
  reg [2:0] out_bin_q;
  wire out_take = reo_out_valid & reo_out_ready;
  wire out_bad = reo_out_tag[MCH_TAG_BAD_BIT];
  wire [2:0] out_mask = reo_out_tag[MCH_TAG_NLOG2_LSB] ? 3'd7 : 3'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seq_q <= {SEQ_W{1'b0}};
      out_bin_q <= 3'd0;
    end else if (out_take) begin
      out_bin_q <= reo_out_last ? 3'd0 : out_bin_q + 1'b1;
      if (reo_out_last) begin
        out_seq_q <= out_seq_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_q) begin
      if (reo_out_valid) begin
        assert (reo_out_tag[MCH_TAG_SYM_LSB+:SEQ_W] == out_seq_q);
        assert (reo_out_tag[MCH_TAG_KIND_LSB+:MCH_KIND_W] == MCH_KIND_DATA);
        assert (reo_out_bin == {{(MCH_BIN_W - 3) {1'b0}}, out_bin_q});
        assert (reo_out_first == (out_bin_q == 3'd0));
        assert (reo_out_last == (out_bad || out_bin_q == out_mask));
      end
    end
    if (!rst_n) begin
      assert (!reo_out_valid);
    end
  end

endmodule
