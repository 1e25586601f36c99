rtl/back/amr_ch_pkg.sv
rtl/back/amr_ch_guard_pkg.sv
rtl/back/amr_ch_delay.sv
rtl/back/amr_ch_smooth.sv
rtl/back/amr_ch_store.sv
rtl/back/amr_ch_front.sv
rtl/back/amr_ch_noise.sv
rtl/back/amr_ch_distortion.sv
rtl/back/amr_ch_refresh.sv
rtl/back/amr_ch_align.sv
rtl/back/amr_ch_lookup.sv
rtl/back/amr_channel_est.sv
rtl/back/amr_eq_tone.sv
rtl/back/amr_eq_ramp.sv
rtl/back/amr_eq_fine.sv
rtl/back/amr_eq_evm_sum.sv
rtl/back/amr_eq_pilot.sv
rtl/back/amr_eq_slip_cpe.sv
rtl/back/amr_eq_track.sv
rtl/back/amr_eq_factor.sv
rtl/back/amr_eq_leakage.sv
rtl/back/amr_eq_rotate.sv
rtl/back/amr_equalizer.sv
rtl/back/amr_dmp_llr.sv
rtl/back/amr_dmp_pack.sv
rtl/back/amr_demapper.sv
rtl/back/amr_out_buffer.sv
