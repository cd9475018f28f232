// Burst framing of the last stage: hold-back of one data beat, tlast, terminator and done.
// We keep the newest data beat back until the next data beat or the burst's end shows
// whether it is the last one. The stage moves only while frm_advance says that the queue
// behind the pipeline has room, and pushes at most one item per cycle.
module mch_eqdm_frame (
    clk,
    rst_n,
    frm_advance,
    frm_in_valid,
    frm_in_ready,
    frm_in_class,
    frm_in_first,
    frm_in_last,
    frm_in_tag,
    frm_in_payload,
    frm_in_side,
    frm_out_valid,
    frm_out_kind,
    frm_out_payload,
    frm_out_side,
    frm_out_user,
    frm_out_last,
    frm_out_done,
    frm_out_ctx,
    frm_out_nsym
);

  parameter integer PAYLOAD_W = 320;
  parameter integer SIDE_W = 4;
  parameter integer HEADER = 0;

  `include "mch_all.vh"
  `include "mch_eqdm.vh"

  input wire clk;
  input wire rst_n;
  input wire frm_advance;
  input wire frm_in_valid;
  output wire frm_in_ready;
  input wire [MCH_CLASS_W-1:0] frm_in_class;
  input wire frm_in_first;
  input wire frm_in_last;
  input wire [MCH_TAG_W-1:0] frm_in_tag;
  input wire [PAYLOAD_W-1:0] frm_in_payload;
  input wire [SIDE_W-1:0] frm_in_side;
  output reg frm_out_valid;
  output reg [MCH_EQ_ITEM_W-1:0] frm_out_kind;
  output reg [PAYLOAD_W-1:0] frm_out_payload;
  output reg [SIDE_W-1:0] frm_out_side;
  output reg [MCH_EQ_USER_W-1:0] frm_out_user;
  output reg frm_out_last;
  output reg frm_out_done;
  output reg [MCH_CTX_W-1:0] frm_out_ctx;
  output reg [MCH_SYM_W-1:0] frm_out_nsym;

  // input register
  reg r1_valid;
  reg [MCH_CLASS_W-1:0] r1_class;
  reg r1_first;
  reg r1_last;
  reg [MCH_TAG_W-1:0] r1_tag;
  reg [PAYLOAD_W-1:0] r1_payload;
  reg [SIDE_W-1:0] r1_side;

  // burst state
  reg held_valid;
  reg [PAYLOAD_W-1:0] held_payload;
  reg [SIDE_W-1:0] held_side;
  reg [MCH_EQ_USER_W-1:0] held_user;
  reg burst_fresh;
  reg sym_pending;
  reg [MCH_SYM_W-1:0] nsym_count;
  reg flush_valid;
  reg flush_term;
  reg [MCH_CTX_W-1:0] flush_ctx;
  reg [MCH_SYM_W-1:0] flush_nsym;

  wire take;
  wire step;
  wire r1_bad;
  wire r1_data;
  wire r1_end;
  wire [MCH_CTX_W-1:0] r1_ctx;
  wire sym_first;
  wire [MCH_SYM_W-1:0] nsym_next;

  assign frm_in_ready = frm_advance & ~flush_valid;
  assign take = frm_in_valid & frm_in_ready;

  // input register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      if (frm_advance && !flush_valid) begin
        r1_valid <= take;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      r1_class <= frm_in_class;
      r1_first <= frm_in_first;
      r1_last <= frm_in_last;
      r1_tag <= frm_in_tag;
      r1_payload <= frm_in_payload;
      r1_side <= frm_in_side;
    end
  end

  // beat decode
  assign step = frm_advance & ~flush_valid & r1_valid;
  assign r1_bad = r1_tag[MCH_TAG_BAD_BIT];
  assign r1_data = (r1_class == MCH_CLASS_DATA) & ~r1_bad;
  assign r1_end = ~r1_bad & r1_last & r1_tag[MCH_TAG_LAST_BIT];
  assign r1_ctx = r1_tag[MCH_TAG_CTX_LSB+:MCH_CTX_W];
  assign sym_first = sym_pending | r1_first;
  assign nsym_next = nsym_count + {{(MCH_SYM_W - 1) {1'b0}}, r1_last & ~r1_bad};

  // burst state and pushed item
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_user <= {MCH_EQ_USER_W{1'b0}};
      burst_fresh <= 1'b1;
      sym_pending <= 1'b0;
      nsym_count <= {MCH_SYM_W{1'b0}};
      flush_valid <= 1'b0;
      flush_term <= 1'b0;
      flush_ctx <= {MCH_CTX_W{1'b0}};
      flush_nsym <= {MCH_SYM_W{1'b0}};
      frm_out_valid <= 1'b0;
      frm_out_kind <= MCH_EQ_ITEM_DATA;
      frm_out_user <= {MCH_EQ_USER_W{1'b0}};
      frm_out_last <= 1'b0;
      frm_out_done <= 1'b0;
      frm_out_ctx <= {MCH_CTX_W{1'b0}};
      frm_out_nsym <= {MCH_SYM_W{1'b0}};
    end else begin
      frm_out_valid <= 1'b0;
      frm_out_last  <= 1'b0;
      frm_out_done  <= 1'b0;

      if (frm_advance && flush_valid) begin
        // second item of a burst end
        frm_out_valid <= 1'b1;
        frm_out_kind <= flush_term ? MCH_EQ_ITEM_TERM : MCH_EQ_ITEM_DATA;
        frm_out_user <= flush_term ? {MCH_EQ_USER_W{1'b0}} : held_user;
        frm_out_last <= 1'b1;
        frm_out_done <= 1'b1;
        frm_out_ctx <= flush_ctx;
        frm_out_nsym <= flush_nsym;
        flush_valid <= 1'b0;
        held_valid <= 1'b0;
        burst_fresh <= 1'b1;
        sym_pending <= 1'b0;
        nsym_count <= {MCH_SYM_W{1'b0}};
      end else if (step) begin
        nsym_count   <= nsym_next;
        frm_out_ctx  <= r1_ctx;
        frm_out_nsym <= nsym_next;

        if (r1_data) begin
          if ((HEADER != 0) && burst_fresh) begin
            frm_out_valid <= 1'b1;
            frm_out_kind <= MCH_EQ_ITEM_HEADER;
            frm_out_user <= {1'b0, 1'b1};
            held_user <= {sym_first, 1'b0};
          end else begin
            frm_out_valid <= held_valid;
            frm_out_kind <= MCH_EQ_ITEM_DATA;
            frm_out_user <= held_user;
            held_user <= {sym_first, burst_fresh};
          end
          held_valid  <= 1'b1;
          burst_fresh <= 1'b0;
          sym_pending <= 1'b0;
          if (r1_end) begin
            flush_valid <= 1'b1;
            flush_term  <= 1'b0;
            flush_ctx   <= r1_ctx;
            flush_nsym  <= nsym_next;
          end
        end else if (r1_bad) begin
          if (held_valid) begin
            frm_out_valid <= 1'b1;
            frm_out_kind <= MCH_EQ_ITEM_DATA;
            frm_out_user <= held_user;
            flush_valid <= 1'b1;
            flush_term <= 1'b1;
            flush_ctx <= r1_ctx;
            flush_nsym <= nsym_count;
          end else begin
            frm_out_valid <= 1'b1;
            frm_out_kind <= burst_fresh ? MCH_EQ_ITEM_SILENT : MCH_EQ_ITEM_TERM;
            frm_out_user <= {MCH_EQ_USER_W{1'b0}};
            frm_out_last <= 1'b1;
            frm_out_done <= 1'b1;
            frm_out_nsym <= nsym_count;
            burst_fresh <= 1'b1;
            sym_pending <= 1'b0;
            nsym_count <= {MCH_SYM_W{1'b0}};
          end
        end else begin
          if (r1_first) begin
            sym_pending <= 1'b1;
          end
          if (r1_end) begin
            frm_out_valid <= 1'b1;
            frm_out_kind <= held_valid ? MCH_EQ_ITEM_DATA : MCH_EQ_ITEM_SILENT;
            frm_out_user <= held_user;
            frm_out_last <= 1'b1;
            frm_out_done <= 1'b1;
            held_valid <= 1'b0;
            burst_fresh <= 1'b1;
            sym_pending <= 1'b0;
            nsym_count <= {MCH_SYM_W{1'b0}};
          end
        end
      end
    end
  end

  // item payload
  always @(posedge clk) begin
    if (frm_advance) begin
      if (flush_valid) begin
        frm_out_payload <= held_payload;
        frm_out_side <= held_side;
      end else if (step) begin
        if (r1_data && (HEADER != 0) && burst_fresh) begin
          frm_out_payload <= r1_payload;
          frm_out_side <= r1_side;
        end else begin
          frm_out_payload <= held_payload;
          frm_out_side <= held_side;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (step && r1_data) begin
      held_payload <= r1_payload;
      held_side <= r1_side;
    end
  end

endmodule
