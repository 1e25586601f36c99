-f rtl/common/macros.f
-f rtl/common.f
-f rtl/front_b.f
dv/checkers/amr_corrector_checker.sv
dv/tests/corr_basic/tb.sv
