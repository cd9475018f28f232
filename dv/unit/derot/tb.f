+incdir+rtl/include
rtl/derot/mch_derot_sin.v
rtl/derot/mch_derot_nco.v
rtl/derot/mch_derot.v
dv/checkers/mch_derot_chk.sv
dv/checkers/mch_derot_bind.sv
dv/unit/derot/tb_derot.sv
