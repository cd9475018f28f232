-f rtl/mch_ofdm_sync.f
+incdir+dv/tb
dv/tb/mch_tb_pkg.sv
dv/tb/mch_tb_adc.sv
dv/tb/mch_tb_axil_master.sv
dv/tb/mch_tb_axil_monitor.sv
dv/tb/mch_tb_stream_source.sv
dv/tb/mch_tb_stream_sink.sv
dv/tb/mch_tb_stream_monitor.sv
dv/tb/mch_tb_bench.sv
dv/tb/mch_tb_sync.sv
