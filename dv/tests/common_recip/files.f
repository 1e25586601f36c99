rtl/common/amr_recip.sv
dv/checkers/amr_latency_checker.sv
dv/tests/arith_common/amr_arith_tb_pkg.sv
dv/tests/common_recip/tb.sv
