-f rtl/common.f
rtl/eqdm/mch_eqdm.v
rtl/top/mch_ofdm_rx.v
