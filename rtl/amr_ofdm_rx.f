-f rtl/common.f
-f rtl/front_a.f
-f rtl/front_b.f
-f rtl/fft.f
-f rtl/est.f
-f rtl/back.f
-f rtl/ctrl.f
rtl/top/amr_ofdm_rx.sv
