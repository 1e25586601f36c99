rtl/common/amr_pkg.sv
rtl/common/amr_ram_pkg.sv
rtl/common/amr_ram_sp.sv
rtl/common/amr_ram_sp_macro.sv
-f rtl/common/macros.f
rtl/back/amr_out_buffer.sv
dv/checkers/amr_out_buffer_checker.sv
dv/tests/obuf_stream/tb.sv
