rtl/common/amr_pkg.sv
rtl/common/amr_seq_pkg.sv
rtl/ctrl/amr_ctrl_header.sv
dv/tests/ctrl_header/tb.sv
