rtl/est/amr_est_table_pkg.sv
rtl/est/amr_est_capture.sv
rtl/est/amr_est_bins.sv
rtl/est/amr_est_edge.sv
rtl/est/amr_est_ratio_lane.sv
rtl/est/amr_est_offset.sv
rtl/est/amr_est_passes.sv
rtl/est/amr_est_coef.sv
rtl/est/amr_est_checks.sv
rtl/est/amr_est_noise.sv
rtl/est/amr_est_post.sv
rtl/est/amr_iq_estimator.sv
