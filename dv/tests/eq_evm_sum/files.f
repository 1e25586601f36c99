rtl/common/amr_cordic_pkg.sv
rtl/back/amr_eq_evm_sum.sv
dv/checkers/amr_eq_evm_sum_checker.sv
dv/tests/arith_common/amr_arith_tb_pkg.sv
dv/tests/eq_evm_sum/tb.sv
