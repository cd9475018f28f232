+incdir+rtl/include
rtl/common/mch_rst_sync.v
rtl/common/mch_ram_sp.v
rtl/common/mch_ram_tp.v
rtl/common/mch_fifo.v
rtl/ctrl/mch_ctrl_fifo.v
rtl/ctrl/mch_rec_client.v
rtl/ctrl/mch_ctrl_regs.v
rtl/ctrl/mch_ctrl_tables.v
rtl/ctrl/mch_ctrl_ctx.v
rtl/ctrl/mch_ctrl_arm.v
rtl/ctrl/mch_ctrl_hold.v
rtl/ctrl/mch_ctrl_report.v
rtl/ctrl/mch_ctrl.v
rtl/cond/mch_cond_agc.v
rtl/cond/mch_cond_chain.v
rtl/cond/mch_cond.v
rtl/bbuf/mch_bbuf_seq.v
rtl/bbuf/mch_bbuf_steps.v
rtl/bbuf/mch_bbuf.v
rtl/derot/mch_derot_sin.v
rtl/derot/mch_derot_nco.v
rtl/derot/mch_derot.v
rtl/cdet/mch_acq_msb.v
rtl/cdet/mch_acq_pairram.v
rtl/cdet/mch_cdet_recip.v
rtl/cdet/mch_cdet_comp.v
rtl/cdet/mch_cdet_corr.v
rtl/cdet/mch_cdet_norm.v
rtl/cdet/mch_cdet.v
rtl/dcor/mch_dcor_scorr.v
rtl/dcor/mch_dcor_div.v
rtl/dcor/mch_dcor_pos.v
rtl/dcor/mch_dcor_edge.v
rtl/dcor/mch_dcor.v
rtl/frac/mch_frac_cordic.v
rtl/frac/mch_frac.v
rtl/fft/mch_fft_delay.v
rtl/fft/mch_fft_bf.v
rtl/common/mch_trig_rom.v
rtl/fft/mch_fft_twiddle.v
rtl/fft/mch_fft.v
rtl/fft/mch_reorder.v
rtl/ioff/mch_ioff.v
rtl/chest/mch_chest_trig.v
rtl/chest/mch_chest_setup.v
rtl/chest/mch_chest_lane.v
rtl/chest/mch_chest_pass.v
rtl/chest/mch_chest_cordic.v
rtl/chest/mch_chest_noise.v
rtl/chest/mch_chest_release.v
rtl/chest/mch_chest_outp.v
rtl/chest/mch_chest_store.v
rtl/chest/mch_chest.v
rtl/track/mch_track_sine.v
rtl/track/mch_track_lrcp.v
rtl/track/mch_track_sincos.v
rtl/track/mch_track_rot.v
rtl/track/mch_track_lattice.v
rtl/track/mch_track_cordic.v
rtl/track/mch_track_div.v
rtl/track/mch_track_geom.v
rtl/track/mch_track_loop.v
rtl/track/mch_track_walk.v
rtl/track/mch_track_sum.v
rtl/track/mch_track_est.v
rtl/track/mch_track_out.v
rtl/track/mch_track.v
rtl/core/mch_skid.v
rtl/core/mch_core.v
