-f rtl/common/macros.f
-f rtl/common.f
rtl/fft/amr_fft_twiddle_pkg.sv
rtl/fft/amr_fft_delay.sv
rtl/fft/amr_fft_butterfly.sv
rtl/fft/amr_fft_rotate.sv
rtl/fft/amr_fft_dft8.sv
rtl/fft/amr_fft_core.sv
-f rtl/est.f
+incdir+dv/model
dv/model/amr_model_pkg.sv
dv/checkers/amr_iq_estimator_checker.sv
+incdir+dv/tests/est_common
dv/tests/est_common/amr_est_if.sv
dv/tests/est_common/amr_est_tb_pkg.sv
dv/tests/est_branch_notch/tb.sv
