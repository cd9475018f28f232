[tasks]
depth3
depth4
depth8

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -G DEPTH=3 -G AW=2 --top mch_formal_ctrl_fifo_top mch_ctrl_fifo.v mch_formal_ctrl_fifo_props.sv mch_formal_ctrl_fifo_top.sv
depth4: read_slang -G DEPTH=4 -G AW=2 --top mch_formal_ctrl_fifo_top mch_ctrl_fifo.v mch_formal_ctrl_fifo_props.sv mch_formal_ctrl_fifo_top.sv
depth8: read_slang -G DEPTH=8 -G AW=3 --top mch_formal_ctrl_fifo_top mch_ctrl_fifo.v mch_formal_ctrl_fifo_props.sv mch_formal_ctrl_fifo_top.sv
prep -top mch_formal_ctrl_fifo_top
memory_map
opt -full

[files]
../../rtl/ctrl/mch_ctrl_fifo.v
mch_formal_ctrl_fifo_props.sv
mch_formal_ctrl_fifo_top.sv
