rtl/common/amr_ram_pkg.sv
rtl/common/amr_ram_sp_macro.sv
rtl/common/amr_ram_rf_macro.sv
rtl/common/amr_ram_sp.sv
rtl/common/amr_ram_1r1w.sv
-f rtl/common/macros.f
dv/tests/common_ram/tb.sv
