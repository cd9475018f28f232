+incdir+rtl/include
rtl/common/mch_ram_sp.v
rtl/bbuf/mch_bbuf_seq.v
rtl/bbuf/mch_bbuf_steps.v
rtl/bbuf/mch_bbuf.v
dv/checkers/mch_bbuf_chk.sv
dv/checkers/mch_bbuf_bind.sv
dv/checkers/mch_formal_bbuf_read_chk.sv
dv/checkers/mch_formal_bbuf_read_bind.sv
dv/unit/bbuf/tb_bbuf.sv
