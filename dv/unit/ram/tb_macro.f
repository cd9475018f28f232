+define+MCH_ASAP7_MACROS
+incdir+rtl/include
rtl/common/mch_ram_sp.v
dv/models/fakeram7_2048x39.v
dv/models/fakeram7_256x32.v
dv/models/fakeram7_256x256.v
dv/unit/ram/tb_ram.sv
