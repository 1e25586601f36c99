rtl/common/amr_pkg.sv
rtl/common/amr_ram_pkg.sv
-f rtl/common/macros.f
+incdir+dv/model
+incdir+dv/tb
dv/model/amr_model_pkg.sv
dv/tb/amr_tb_if.sv
dv/tb/amr_tb_pkg.sv
dv/checkers/amr_ofdm_rx_checker.sv
dv/gate/amr_gate_count_monitor.sv
