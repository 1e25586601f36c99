rtl/common/amr_pkg.sv
rtl/common/amr_math_pkg.sv
rtl/common/amr_seq_pkg.sv
rtl/common/amr_ram_pkg.sv
rtl/common/amr_ram_1r1w.sv
rtl/common/amr_ram_rf_macro.sv
-f rtl/common/macros.f
rtl/common/amr_cordic_pkg.sv
rtl/common/amr_cordic_rot.sv
rtl/common/amr_cordic_vec.sv
rtl/common/amr_recip.sv
rtl/back/amr_ch_guard_pkg.sv
rtl/back/amr_ch_delay.sv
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
dv/checkers/amr_equalizer_checker.sv
dv/checkers/amr_eq_factor_checker.sv
dv/checkers/amr_eq_evm_sum_checker.sv
dv/tests/eq_common/amr_eq_tb_pkg.sv
dv/tests/eq_timing/tb.sv
