+incdir+rtl/include
+incdir+dv/unit/track
rtl/common/mch_ram_sp.v
rtl/fft/mch_reorder.v
rtl/track/mch_track_sine.v
rtl/track/mch_track_lrcp.v
rtl/track/mch_track_sincos.v
rtl/track/mch_track_rot.v
rtl/track/mch_track_lattice.v
rtl/track/mch_track_cordic.v
rtl/track/mch_track_div.v
rtl/common/mch_fifo.v
rtl/track/mch_track_geom.v
rtl/track/mch_track_loop.v
rtl/ctrl/mch_rec_client.v
rtl/track/mch_track_walk.v
rtl/track/mch_track_sum.v
rtl/track/mch_track_est.v
rtl/track/mch_track_out.v
rtl/track/mch_track.v
dv/tb/mch_tb_rec_store.sv
dv/unit/track/tb_track_exact.sv
dv/checkers/mch_track_chk.sv
dv/checkers/mch_track_bind.sv
dv/checkers/mch_rec_client_chk.sv
dv/checkers/mch_rec_client_bind.sv
