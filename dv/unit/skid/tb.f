+incdir+rtl/include
rtl/core/mch_skid.v
dv/checkers/mch_skid_chk.sv
dv/checkers/mch_skid_bind.sv
dv/unit/skid/tb_skid.sv
