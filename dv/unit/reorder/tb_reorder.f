+incdir+rtl/include
rtl/common/mch_ram_sp.v
rtl/fft/mch_reorder.v
dv/checkers/mch_reorder_chk.sv
dv/checkers/mch_reorder_bind.sv
dv/checkers/mch_formal_reorder_chk.sv
dv/checkers/mch_formal_reorder_bind.sv
dv/unit/reorder/tb_reorder.sv
