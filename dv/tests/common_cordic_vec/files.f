rtl/common/amr_cordic_pkg.sv
rtl/common/amr_cordic_vec.sv
dv/checkers/amr_latency_checker.sv
dv/tests/arith_common/amr_arith_tb_pkg.sv
dv/tests/common_cordic_vec/tb.sv
