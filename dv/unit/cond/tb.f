+incdir+rtl/include
rtl/cond/mch_cond_agc.v
rtl/cond/mch_cond_chain.v
rtl/cond/mch_cond.v
dv/checkers/mch_cond_chk.sv
dv/checkers/mch_cond_bind.sv
dv/checkers/mch_cond_agc_chk.sv
dv/checkers/mch_cond_agc_bind.sv
dv/unit/cond/tb_cond.sv
dv/checkers/mch_cond_dc_chk.sv
dv/checkers/mch_cond_dc_bind.sv
