// Shared testbench definitions, error accounting and descriptor and report helpers
package mch_tb_pkg;

`include "mch_all.vh"

  int unsigned error_count = 0;
  int unsigned check_count = 0;

  function automatic void fail(string what);
    error_count++;
    $error("%s", what);
  endfunction

  function automatic void check(bit condition, string what);
    check_count++;
    if (!condition) fail(what);
  endfunction

  function automatic void check_eq(logic [255:0] observed, logic [255:0] expected, string what);
    check_count++;
    if (observed !== expected) fail($sformatf("%s: expected 0x%0h, observed 0x%0h", what, expected, observed));
  endfunction

  // one stream beat as the sinks keep it (up to 256 data bits and 8 user bits)
  typedef struct {
    logic [255:0] data;
    logic [255:0] mask;
    logic         last;
    logic [7:0]   user;
    bit           check_side;
  } beat_t;

  typedef beat_t beat_list_t[$];

  // descriptor fields
  typedef struct {
    bit [15:0] tag;
    int        nlog2;
    bit [3:0]  chains;
    bit [1:0]  modulation;
    bit        tset;
    bit        preset;
    int        pairs;
    int        cp;
    int        window;
    int        spacing;
    longint unsigned start;
    int        ndata;
    int        used;
    int        pspace;
    int        pperiod;
    bit [7:0]  gain;
    int        doppler;
    int        ramp;
  } desc_t;

  // a legal one-chain N=256 descriptor to start from
  function automatic desc_t desc_default(bit [15:0] tag, longint unsigned start);
    desc_t d;
    d.tag = tag;
    d.nlog2 = 8;
    d.chains = 4'b0001;
    d.modulation = MCH_MOD_QPSK;
    d.tset = 0;
    d.preset = 0;
    d.pairs = 1;
    d.cp = 32;
    d.window = 256;
    d.spacing = 0;
    d.start = start;
    d.ndata = 4;
    d.used = 200;
    d.pspace = 8;
    d.pperiod = 1;
    d.gain = 0;
    d.doppler = 0;
    d.ramp = 0;
    return d;
  endfunction

  function automatic logic [MCH_DESC_W-1:0] desc_pack(desc_t d);
    logic [MCH_DESC_W-1:0] w;
    w = '0;
    w[MCH_DESC_TAG_LSB +: MCH_DESC_TAG_W] = d.tag;
    w[MCH_DESC_NLOG2_LSB +: MCH_NLOG2_W] = d.nlog2[MCH_NLOG2_W-1:0];
    w[MCH_DESC_CHAINS_LSB +: MCH_CHAINS] = d.chains;
    w[MCH_DESC_MOD_LSB +: 2] = d.modulation;
    w[MCH_DESC_TSET_BIT] = d.tset;
    w[MCH_DESC_PRESET_EN_BIT] = d.preset;
    w[MCH_DESC_PAIRS_LSB +: MCH_PAIRS_W] = d.pairs[MCH_PAIRS_W-1:0];
    w[MCH_DESC_CP_LSB +: MCH_CP_W] = d.cp[MCH_CP_W-1:0];
    w[MCH_DESC_WIN_LSB +: MCH_WIN_W] = d.window[MCH_WIN_W-1:0];
    w[MCH_DESC_SPACING_LSB +: MCH_SPACING_W] = d.spacing[MCH_SPACING_W-1:0];
    w[MCH_DESC_START_LSB +: MCH_TIME_W] = d.start;
    w[MCH_DESC_NDATA_LSB +: MCH_SYM_W] = d.ndata[MCH_SYM_W-1:0];
    w[MCH_DESC_USED_LSB +: MCH_USED_W] = d.used[MCH_USED_W-1:0];
    w[MCH_DESC_PSPACE_LSB +: MCH_DESC_PSPACE_W] = d.pspace[MCH_DESC_PSPACE_W-1:0];
    w[MCH_DESC_PPERIOD_LSB +: MCH_DESC_PPERIOD_W] = d.pperiod[MCH_DESC_PPERIOD_W-1:0];
    w[MCH_DESC_PRESET_LSB +: MCH_GAIN_W] = d.gain;
    w[MCH_DESC_DOPPLER_LSB +: MCH_PHASE_W] = d.doppler;
    w[MCH_DESC_RAMP_LSB +: MCH_RAMP_W] = d.ramp;
    return w;
  endfunction

  // report fields
  function automatic int unsigned rpt_tag(logic [MCH_RPT_W-1:0] r);
    return r[MCH_RPT_TAG_LSB +: 16];
  endfunction

  function automatic int unsigned rpt_status(logic [MCH_RPT_W-1:0] r);
    return r[MCH_RPT_STATUS_LSB +: MCH_STATUS_W];
  endfunction

  function automatic int unsigned rpt_peak(logic [MCH_RPT_W-1:0] r);
    return r[MCH_RPT_PEAK_LSB +: MCH_PEAK_W];
  endfunction

  function automatic logic [MCH_RPT_W-1:0] rpt_short(bit [15:0] tag, bit [3:0] status);
    logic [MCH_RPT_W-1:0] r;
    r = '0;
    r[MCH_RPT_TAG_LSB +: 16] = tag;
    r[MCH_RPT_STATUS_LSB +: MCH_STATUS_W] = status;
    return r;
  endfunction

  function automatic logic [MCH_RPT_W-1:0] rpt_peak_mask();
    logic [MCH_RPT_W-1:0] m;
    m = '1;
    m[MCH_RPT_PEAK_LSB +: MCH_PEAK_W] = '0;
    return m;
  endfunction

  // fields of two reports that differ under the mask, for readable failures
  function automatic string rpt_diff(logic [MCH_RPT_W-1:0] want, logic [MCH_RPT_W-1:0] got, logic [MCH_RPT_W-1:0] mask);
    string names[13];
    int lsb[13];
    int width[13];
    string text;
    names = '{"tag", "status", "g", "ctx", "flags", "peak", "timing", "frac", "fine", "nsym", "slips", "stuffs", "nv"};
    lsb = '{MCH_RPT_TAG_LSB, MCH_RPT_STATUS_LSB, MCH_RPT_G_LSB, MCH_RPT_CTX_LSB, MCH_RPT_FLAGS_LSB, MCH_RPT_PEAK_LSB,
            MCH_RPT_TIMING_LSB, MCH_RPT_FRAC_LSB, MCH_RPT_FINE_LSB, MCH_RPT_NSYM_LSB, MCH_RPT_SLIPS_LSB,
            MCH_RPT_STUFFS_LSB, MCH_RPT_NV_LSB};
    width = '{16, 4, 5, 6, 16, 16, 64, 16, 16, 12, 8, 8, 64};
    text = "";
    for (int k = 0; k < 13; k++) begin
      logic [63:0] w, g, m;
      w = (want >> lsb[k]) & ((65'd1 << width[k]) - 1);
      g = (got >> lsb[k]) & ((65'd1 << width[k]) - 1);
      m = (mask >> lsb[k]) & ((65'd1 << width[k]) - 1);
      if ((w & m) != (g & m)) text = {text, $sformatf(" %s 0x%0h/0x%0h", names[k], w, g)};
    end
    return text == "" ? "" : {" (expected/observed:", text, ")"};
  endfunction

  function automatic string llr_list(logic [255:0] word);
    string text;
    text = "";
    for (int i = 0; i < MCH_LLR_NUM; i++) text = {text, $sformatf(" %0d", $signed(word[MCH_LLR_W*i +: MCH_LLR_W]))};
    return text;
  endfunction

  function automatic string status_name(int unsigned s);
    case (s)
      MCH_STATUS_OK: return "OK";
      MCH_STATUS_TIMEOUT: return "TIMEOUT";
      MCH_STATUS_INVALID: return "INVALID";
      MCH_STATUS_LATE: return "LATE";
      MCH_STATUS_ABORT: return "ABORT";
      MCH_STATUS_OVERFLOW: return "OVERFLOW";
      default: return $sformatf("status%0d", s);
    endcase
  endfunction

endpackage
