-f rtl/common/macros.f
-f rtl/common.f
-f rtl/front_b.f
dv/checkers/amr_delay_line_checker.sv
dv/checkers/amr_dly_marker_queue_checker.sv
dv/tests/dly_basic/tb.sv
