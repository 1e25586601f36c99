rtl/fft/amr_fft_twiddle_pkg.sv
rtl/fft/amr_fft_delay.sv
rtl/fft/amr_fft_butterfly.sv
rtl/fft/amr_fft_rotate.sv
rtl/fft/amr_fft_dft8.sv
rtl/fft/amr_fft_core.sv
rtl/fft/amr_fft_order.sv
rtl/fft/amr_fft_obuf.sv
rtl/fft/amr_fft.sv
