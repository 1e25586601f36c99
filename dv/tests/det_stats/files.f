-f rtl/common.f
rtl/common/amr_seq_pkg.sv
-f rtl/front_a.f
dv/checkers/amr_frame_detect_checker.sv
dv/tests/det_common/amr_det_tb_if.sv
dv/tests/det_common/amr_det_tb_pkg.sv
dv/tests/det_stats/tb.sv
