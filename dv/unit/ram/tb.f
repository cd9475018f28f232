+incdir+rtl/include
rtl/common/mch_ram_sp.v
dv/unit/ram/tb_ram.sv
