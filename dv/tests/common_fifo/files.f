rtl/common/amr_ram_pkg.sv
rtl/common/amr_ram_rf_macro.sv
rtl/common/amr_ram_1r1w.sv
rtl/common/amr_fifo.sv
-f rtl/common/macros.f
dv/checkers/amr_fifo_checker.sv
dv/tests/common_fifo/tb.sv
