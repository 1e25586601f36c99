rtl/common/amr_pkg.sv
rtl/common/amr_seq_pkg.sv
rtl/ctrl/amr_ctrl_header.sv
rtl/ctrl/amr_ctrl_state.sv
rtl/ctrl/amr_ctrl_evm.sv
rtl/ctrl/amr_ctrl_timing.sv
rtl/ctrl/amr_ctrl_sched.sv
rtl/ctrl/amr_ctrl_account.sv
rtl/ctrl/amr_frame_ctrl.sv
dv/checkers/amr_frame_ctrl_checker.sv
+incdir+dv/tests/ctrl_common
dv/tests/ctrl_sched/ctrl_if.sv
dv/tests/ctrl_sched/ctrl_env.sv
dv/tests/ctrl_slip_restart/tb.sv
