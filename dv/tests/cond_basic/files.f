rtl/common/amr_pkg.sv
rtl/common/amr_seq_pkg.sv
rtl/common/amr_ram_pkg.sv
rtl/common/amr_ram_1r1w.sv
rtl/common/amr_ram_rf_macro.sv
rtl/common/amr_recip.sv
rtl/common/amr_corr_sincos_table.sv
-f rtl/common/macros.f
rtl/front/amr_cond_dc_fit.sv
rtl/front/amr_input_cond.sv
dv/checkers/amr_input_cond_checker.sv
dv/tests/cond_basic/tb.sv
