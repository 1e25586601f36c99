rtl/common/amr_recip.sv
dv/checkers/amr_latency_checker.sv
dv/tests/common_recip/tb.sv
