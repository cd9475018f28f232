-f rtl/common.f
rtl/eqdm/mch_symout.v
rtl/top/mch_ofdm_sync.v
