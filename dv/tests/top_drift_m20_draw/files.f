-f rtl/amr_ofdm_rx.f
-f rtl/common/macros.f
+incdir+dv/model
+incdir+dv/tb
dv/model/amr_model_pkg.sv
dv/tb/amr_tb_if.sv
dv/tb/amr_tb_pkg.sv
dv/checkers/amr_ofdm_rx_checker.sv
dv/checkers/amr_slot_timing_checker.sv
dv/tests/top_drift_m20_draw/test.sv
dv/tb/tb.sv
