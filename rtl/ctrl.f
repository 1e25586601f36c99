rtl/ctrl/amr_ctrl_header.sv
rtl/ctrl/amr_ctrl_state.sv
rtl/ctrl/amr_ctrl_evm.sv
rtl/ctrl/amr_ctrl_timing.sv
rtl/ctrl/amr_ctrl_sched.sv
rtl/ctrl/amr_ctrl_account.sv
rtl/ctrl/amr_frame_ctrl.sv
rtl/ctrl/amr_regs_counters.sv
rtl/ctrl/amr_regs_log.sv
rtl/ctrl/amr_regs.sv
