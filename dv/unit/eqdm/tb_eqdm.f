+incdir+rtl/include
rtl/common/mch_fifo.v
rtl/eqdm/mch_eqdm_delay.v
rtl/eqdm/mch_eqdm_frame.v
rtl/eqdm/mch_eqdm_outq.v
rtl/eqdm/mch_eqdm_seed.v
rtl/eqdm/mch_eqdm_recip.v
rtl/eqdm/mch_eqdm_axis.v
rtl/eqdm/mch_eqdm_pick.v
rtl/eqdm/mch_eqdm_gain.v
rtl/eqdm/mch_eqdm.v
dv/unit/eqdm/tb_eqdm.sv
dv/checkers/mch_eqdm_chk.sv
dv/checkers/mch_eqdm_bind.sv
dv/checkers/mch_copy_chk.sv
dv/checkers/mch_eqdm_copy_bind.sv
