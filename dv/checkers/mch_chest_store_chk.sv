// Channel store checker: every read returns the last word written to its block and address,
// exactly MCH_CHEST_STORE_LAT cycles after it was decided, and keeps it until the next read
module mch_chest_store_chk (
    clk,
    rst_n,
    pass_en,
    pass_blk,
    pass_addr,
    pass_wdata,
    outp_en,
    outp_we,
    outp_blk,
    outp_addr,
    outp_wdata,
    rdata
);

  `include "mch_all.vh"
  `include "mch_chest.vh"

  localparam integer WordW = MCH_CHAINS * MCH_CHEST_WORD_W;

  input wire clk;
  input wire rst_n;
  input wire pass_en;
  input wire [MCH_CHEST_BLK_W-1:0] pass_blk;
  input wire [MCH_CHEST_BLK_AW-1:0] pass_addr;
  input wire [WordW-1:0] pass_wdata;
  input wire outp_en;
  input wire outp_we;
  input wire [MCH_CHEST_BLK_W-1:0] outp_blk;
  input wire [MCH_CHEST_BLK_AW-1:0] outp_addr;
  input wire [WordW-1:0] outp_wdata;
  input wire [WordW-1:0] rdata;

  // Shadow of the store, written when a request is decided. Both lanes pass the same
  // registers, so a read sees every write decided before it.
  logic [WordW-1:0] shadow[int];
  logic [MCH_CHEST_STORE_LAT-1:0] due_q;
  logic [MCH_CHEST_STORE_LAT-1:0] known_q;
  logic [WordW-1:0] expect_q[0:MCH_CHEST_STORE_LAT-1];
  logic [WordW-1:0] held_q;
  logic held_known_q;
  logic outp_read;
  int key;

  assign outp_read = outp_en && !outp_we;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // a write in flight is dropped by reset, so nothing written before it is checked
      shadow.delete();
      due_q <= '0;
      known_q <= '0;
      held_known_q <= 1'b0;
    end else begin
      if (pass_en) shadow[pass_blk*MCH_CHEST_BLK_DEPTH+pass_addr] = pass_wdata;
      if (outp_en && outp_we) shadow[outp_blk*MCH_CHEST_BLK_DEPTH+outp_addr] = outp_wdata;
      key = outp_blk * MCH_CHEST_BLK_DEPTH + outp_addr;
      due_q <= {due_q[MCH_CHEST_STORE_LAT-2:0], outp_read};
      known_q <= {known_q[MCH_CHEST_STORE_LAT-2:0], outp_read && shadow.exists(key)};
      expect_q[0] <= shadow.exists(key) ? shadow[key] : '0;
      for (int i = 1; i < MCH_CHEST_STORE_LAT; i++) expect_q[i] <= expect_q[i-1];
      if (due_q[MCH_CHEST_STORE_LAT-1]) begin
        held_q <= expect_q[MCH_CHEST_STORE_LAT-1];
        held_known_q <= known_q[MCH_CHEST_STORE_LAT-1];
      end
    end
  end

  // the lanes never write one block in the same cycle, and never meet a read there
  a_store_lanes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pass_en && outp_en && pass_blk == outp_blk));

  // the word read is on the output from its due cycle until the next read's word
  a_store_read_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    due_q[MCH_CHEST_STORE_LAT-1] && known_q[MCH_CHEST_STORE_LAT-1] |->
      rdata == expect_q[MCH_CHEST_STORE_LAT-1]);

  a_store_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_known_q && !due_q[MCH_CHEST_STORE_LAT-1] |-> rdata == held_q);

endmodule
