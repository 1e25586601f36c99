rtl/common/amr_sqrt.sv
dv/checkers/amr_sqrt_checker.sv
dv/tests/common_sqrt/tb.sv
