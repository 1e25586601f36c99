rtl/common/amr_pkg.sv
rtl/ctrl/amr_regs_counters.sv
rtl/ctrl/amr_regs_log.sv
rtl/ctrl/amr_regs.sv
dv/checkers/amr_regs_checker.sv
dv/tests/regs_apb/regs_header.c
dv/tests/regs_apb/tb.sv
