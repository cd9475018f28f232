-f rtl/common.f
rtl/eqdm/mch_eqdm_delay.v
rtl/eqdm/mch_eqdm_frame.v
rtl/eqdm/mch_eqdm_outq.v
rtl/eqdm/mch_symout.v
rtl/top/mch_ofdm_sync.v
