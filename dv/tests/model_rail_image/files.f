+incdir+dv/model
dv/model/amr_model_pkg.sv
dv/tests/model_rail_image/tb.sv
