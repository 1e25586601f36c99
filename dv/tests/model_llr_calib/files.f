+incdir+dv/model
dv/model/amr_model_pkg.sv
dv/tests/model_llr_calib/tb.sv
