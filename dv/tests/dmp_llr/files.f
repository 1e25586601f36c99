rtl/common/amr_pkg.sv
rtl/back/amr_ch_guard_pkg.sv
rtl/back/amr_dmp_llr.sv
rtl/back/amr_dmp_pack.sv
rtl/back/amr_demapper.sv
dv/checkers/amr_demapper_checker.sv
dv/tests/dmp_llr/tb.sv
