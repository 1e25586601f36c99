rtl/front/amr_cond_dc_fit.sv
rtl/front/amr_input_cond.sv
rtl/front/amr_det_pkg.sv
rtl/front/amr_det_lag.sv
rtl/front/amr_det_xcorr.sv
rtl/front/amr_det_peak.sv
rtl/front/amr_det_sync.sv
rtl/front/amr_frame_detect.sv
