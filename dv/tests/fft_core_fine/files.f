+define+AMR_FFT_TB_MUL_W=18
-f rtl/common/macros.f
-f rtl/common.f
-f rtl/fft.f
dv/tests/fft_common/amr_fft_tb_pkg.sv
dv/checkers/amr_fft_core_checker.sv
dv/tests/fft_core/tb.sv
