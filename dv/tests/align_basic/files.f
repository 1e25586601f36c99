rtl/common/amr_pkg.sv
rtl/front/amr_symbol_align.sv
dv/checkers/amr_symbol_align_checker.sv
dv/tests/align_basic/tb.sv
