-f rtl/common/macros.f
-f rtl/common.f
rtl/est/amr_est_table_pkg.sv
rtl/est/amr_est_noise.sv
dv/tests/est_noise/tb.sv
