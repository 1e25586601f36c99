rtl/common/amr_pkg.sv
rtl/common/amr_seq_pkg.sv
rtl/common/amr_reset_sync.sv
rtl/front/amr_input_cond.sv
rtl/front/amr_frame_detect.sv
-f rtl/front_b.f
rtl/est/amr_iq_estimator.sv
rtl/fft/amr_fft.sv
rtl/back/amr_channel_est.sv
rtl/back/amr_equalizer.sv
rtl/back/amr_demapper.sv
rtl/back/amr_out_buffer.sv
rtl/ctrl/amr_frame_ctrl.sv
rtl/ctrl/amr_regs.sv
rtl/top/amr_ofdm_rx.sv
