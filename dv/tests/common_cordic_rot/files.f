rtl/common/amr_cordic_rot.sv
dv/checkers/amr_cordic_rot_checker.sv
dv/tests/common_cordic_rot/tb.sv
