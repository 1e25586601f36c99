rtl/common/amr_recip.sv
dv/checkers/amr_recip_checker.sv
dv/tests/common_recip/tb.sv
