+incdir+rtl/include
rtl/common/mch_fifo.v
rtl/eqdm/mch_eqdm_delay.v
rtl/eqdm/mch_eqdm_frame.v
rtl/eqdm/mch_eqdm_outq.v
rtl/eqdm/mch_symout.v
dv/unit/symout/tb_symout.sv
dv/checkers/mch_eqdm_chk.sv
dv/checkers/mch_eqdm_bind.sv
dv/checkers/mch_formal_symout_chk.sv
dv/checkers/mch_formal_symout_bind.sv
