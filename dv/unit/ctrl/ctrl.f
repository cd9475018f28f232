+incdir+rtl/include
+incdir+dv/unit/ctrl
rtl/common/mch_ram_sp.v
rtl/common/mch_ram_tp.v
rtl/ctrl/mch_ctrl_fifo.v
rtl/ctrl/mch_ctrl_regs.v
rtl/ctrl/mch_ctrl_tables.v
rtl/ctrl/mch_ctrl_ctx.v
rtl/ctrl/mch_ctrl_arm.v
rtl/ctrl/mch_ctrl_hold.v
rtl/ctrl/mch_ctrl_report.v
rtl/ctrl/mch_ctrl.v
dv/checkers/mch_ctrl_chk.sv
dv/checkers/mch_ctrl_fifo_chk.sv
dv/checkers/mch_ctrl_bind.sv
dv/checkers/mch_cover_ctrl_chk.sv
dv/checkers/mch_cover_ctrl_bind.sv
dv/checkers/mch_formal_ctrl_chk.sv
dv/checkers/mch_formal_ctrl_fifo_chk.sv
dv/checkers/mch_formal_ctrl_bind.sv
dv/unit/ctrl/tb_ctrl.sv
dv/checkers/mch_ctrl_dc_chk.sv
dv/checkers/mch_ctrl_dc_bind.sv
