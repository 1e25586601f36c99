rtl/common/amr_pkg.sv
rtl/front/amr_input_cond.sv
dv/checkers/amr_input_cond_checker.sv
dv/tests/cond_basic/tb.sv
