rtl/common/amr_pkg.sv
rtl/ctrl/amr_ctrl_account.sv
dv/tests/ctrl_account/tb.sv
