[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 10
bmc: mode bmc
bmc: depth 60

[engines]
smtbmc bitwuzla

[script]
~bmc: read_slang -I include --top mch_track mch_formal_ram_stub.v mch_fifo.v mch_rec_client.v mch_track.v mch_track_cordic.v mch_track_div.v mch_track_est.v mch_track_geom.v mch_track_lattice.v mch_track_loop.v mch_track_lrcp.v mch_track_out.v mch_track_rot.v mch_track_sincos.v mch_track_sine.v mch_track_sum.v mch_track_walk.v  mch_formal_walk_est_props.sv mch_formal_walk_est_props_bind.sv
bmc: read_slang -D MCH_FORMAL_NO_LEMMAS -I include --top mch_track mch_formal_ram_stub.v mch_fifo.v mch_rec_client.v mch_track.v mch_track_cordic.v mch_track_div.v mch_track_est.v mch_track_geom.v mch_track_lattice.v mch_track_loop.v mch_track_lrcp.v mch_track_out.v mch_track_rot.v mch_track_sincos.v mch_track_sine.v mch_track_sum.v mch_track_walk.v  mch_formal_walk_est_props.sv mch_formal_walk_est_props_bind.sv
prep -top mch_track
flatten
cutpoint w:u_walk.snapshot_ok w:u_walk.inflight_q w:u_est.outstanding
delete -port o:*
select -set coi t:$check %ci*
delete t:* @coi %d
setundef -anyseq
opt -full
opt_clean

[files]
include ../../rtl/include
mch_formal_ram_stub.v
../../rtl/common/mch_fifo.v
../../rtl/ctrl/mch_rec_client.v
../../rtl/track/mch_track.v
../../rtl/track/mch_track_cordic.v
../../rtl/track/mch_track_div.v
../../rtl/track/mch_track_est.v
../../rtl/track/mch_track_geom.v
../../rtl/track/mch_track_lattice.v
../../rtl/track/mch_track_loop.v
../../rtl/track/mch_track_lrcp.v
../../rtl/track/mch_track_out.v
../../rtl/track/mch_track_rot.v
../../rtl/track/mch_track_sincos.v
../../rtl/track/mch_track_sine.v
../../rtl/track/mch_track_sum.v
../../rtl/track/mch_track_walk.v
mch_formal_walk_est_props.sv
mch_formal_walk_est_props_bind.sv
