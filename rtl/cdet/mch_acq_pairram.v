// Read-modify-write engine for a stream of entries on a single-port RAM.
// A word holds two entries, even in the low half. The word is read when its even entry
// arrives (or its odd entry when a run starts there) and written back, with both new
// entries, in the next cycle that has no read. An even entry that ends its run is written
// back alone, with the odd entry as it was read. Every request returns the old entry exactly
// three cycles later, and the client answers with the new entry in that same cycle.
module mch_acq_pairram (
    clk,
    rst_n,
    pr_restart,
    pr_req_valid,
    pr_req_addr,
    pr_req_odd,
    pr_req_start,
    pr_req_last,
    pr_out_valid,
    pr_out_old,
    pr_new,
    pr_scan_valid,
    pr_scan_addr,
    pr_scan_data,
    pr_idle
);

  parameter integer ENTRY_W = 32;
  parameter integer LANES = 1;
  parameter integer DEPTH = 256;
  parameter integer AW = 8;

  localparam integer WordW = 2 * ENTRY_W;

  input wire clk;
  input wire rst_n;
  input wire pr_restart;
  input wire pr_req_valid;
  input wire [AW-1:0] pr_req_addr;
  input wire pr_req_odd;
  input wire pr_req_start;
  input wire pr_req_last;
  output wire pr_out_valid;
  output wire [LANES*ENTRY_W-1:0] pr_out_old;
  input wire [LANES*ENTRY_W-1:0] pr_new;
  input wire pr_scan_valid;
  input wire [AW-1:0] pr_scan_addr;
  output wire [LANES*WordW-1:0] pr_scan_data;
  output wire pr_idle;

  wire req_read;
  wire ram_en;
  wire ram_we;
  wire [AW-1:0] ram_addr;
  wire [LANES*WordW-1:0] ram_rdata;
  wire [LANES*WordW-1:0] word_s2;

  reg valid_s1;
  reg odd_s1;
  reg read_s1;
  reg start_s1;
  reg last_s1;
  reg [AW-1:0] addr_s1;
  reg valid_s2;
  reg odd_s2;
  reg read_s2;
  reg start_s2;
  reg last_s2;
  reg [AW-1:0] addr_s2;
  reg [LANES*WordW-1:0] hold_q;

  reg out_valid_q;
  reg out_odd_q;
  reg out_start_q;
  reg out_last_q;
  reg [AW-1:0] out_addr_q;
  reg [LANES*ENTRY_W-1:0] out_old_q;
  reg [LANES*ENTRY_W-1:0] out_other_q;
  reg [LANES*ENTRY_W-1:0] wlow_q;

  reg wpend_q;
  reg [AW-1:0] waddr_q;
  reg [LANES*WordW-1:0] wdata_q;

  wire out_complete;

  // request slot
  assign req_read = pr_req_valid & (~pr_req_odd | pr_req_start);
  assign ram_en   = req_read | wpend_q | pr_scan_valid;
  assign ram_we   = ~req_read & wpend_q;
  assign ram_addr = req_read ? pr_req_addr : (wpend_q ? waddr_q : pr_scan_addr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (pr_restart) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      valid_s1 <= pr_req_valid;
      valid_s2 <= valid_s1;
      out_valid_q <= valid_s2;
    end
  end

  always @(posedge clk) begin
    odd_s1   <= pr_req_odd;
    read_s1  <= req_read;
    start_s1 <= pr_req_start;
    last_s1  <= pr_req_last;
    addr_s1  <= pr_req_addr;
    odd_s2   <= odd_s1;
    read_s2  <= read_s1;
    start_s2 <= start_s1;
    last_s2  <= last_s1;
    addr_s2  <= addr_s1;
  end

  // old entry selection
  assign word_s2 = read_s2 ? ram_rdata : hold_q;

  always @(posedge clk) begin
    if (valid_s2 && read_s2) begin
      hold_q <= ram_rdata;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      always @(posedge clk) begin
        out_old_q[lane*ENTRY_W+:ENTRY_W] <= odd_s2 ? word_s2[lane*WordW+ENTRY_W+:ENTRY_W]
                                                   : word_s2[lane*WordW+:ENTRY_W];
        out_other_q[lane*ENTRY_W+:ENTRY_W] <= odd_s2 ? word_s2[lane*WordW+:ENTRY_W]
                                                     : word_s2[lane*WordW+ENTRY_W+:ENTRY_W];
      end

      mch_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WordW),
          .AW(AW)
      ) u_ram (
          .clk(clk),
          .ram_en(ram_en),
          .ram_we(ram_we),
          .ram_addr(ram_addr),
          .ram_wdata(wdata_q[lane*WordW+:WordW]),
          .ram_rdata(ram_rdata[lane*WordW+:WordW])
      );
    end
  endgenerate

  always @(posedge clk) begin
    out_odd_q   <= odd_s2;
    out_start_q <= start_s2;
    out_last_q  <= last_s2;
    out_addr_q  <= addr_s2;
  end

  // write-back of completed pairs
  assign out_complete = out_valid_q && (out_odd_q || out_last_q);

  always @(posedge clk) begin
    if (out_valid_q && !out_odd_q) begin
      wlow_q <= pr_new;
    end
  end

  genvar wl;
  generate
    for (wl = 0; wl < LANES; wl = wl + 1) begin : g_wdata
      always @(posedge clk) begin
        if (out_valid_q && out_odd_q) begin
          wdata_q[wl*WordW+:WordW] <= {
            pr_new[wl*ENTRY_W+:ENTRY_W],
            out_start_q ? out_other_q[wl*ENTRY_W+:ENTRY_W] : wlow_q[wl*ENTRY_W+:ENTRY_W]
          };
        end else if (out_valid_q && out_last_q) begin
          wdata_q[wl*WordW+:WordW] <= {
            out_other_q[wl*ENTRY_W+:ENTRY_W], pr_new[wl*ENTRY_W+:ENTRY_W]
          };
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpend_q <= 1'b0;
      waddr_q <= {AW{1'b0}};
    end else if (pr_restart) begin
      wpend_q <= 1'b0;
    end else if (out_complete) begin
      wpend_q <= 1'b1;
      waddr_q <= out_addr_q;
    end else if (ram_we) begin
      wpend_q <= 1'b0;
    end
  end

  assign pr_out_valid = out_valid_q;
  assign pr_out_old = out_old_q;
  assign pr_scan_data = ram_rdata;
  assign pr_idle = ~valid_s1 & ~valid_s2 & ~out_valid_q & ~wpend_q;

endmodule
