rtl/common/amr_pkg.sv
rtl/common/amr_math_pkg.sv
rtl/back/amr_ch_guard_pkg.sv
rtl/common/amr_recip.sv
rtl/back/amr_eq_tone.sv
dv/tests/eq_tone_share/tb.sv
