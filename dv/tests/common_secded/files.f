rtl/common/amr_pkg.sv
rtl/common/amr_secded_enc.sv
rtl/common/amr_secded_dec.sv
dv/tests/common_secded/tb.sv
