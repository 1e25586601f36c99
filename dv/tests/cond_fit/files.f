rtl/common/amr_pkg.sv
rtl/common/amr_recip.sv
rtl/common/amr_corr_sincos_table.sv
rtl/front/amr_cond_dc_fit.sv
dv/tests/cond_fit/tb.sv
