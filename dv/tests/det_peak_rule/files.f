-f rtl/common/macros.f
-f rtl/common.f
-f rtl/front_a.f
dv/checkers/amr_frame_detect_checker.sv
+incdir+dv/model
dv/model/amr_model_pkg.sv
+incdir+dv/tests/det_common
dv/tests/det_common/amr_det_tb_if.sv
dv/tests/det_common/amr_det_tb_pkg.sv
dv/tests/det_peak_rule/tb.sv
