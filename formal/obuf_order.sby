# Output-buffer ordering: packets leave whole, in the order their symbols
# arrived, with drops only. Bounded model check of depth 12 from reset, with
# symbols of one to three beats so that the buffer fills, drops and wraps
# within the depth. Deeper runs grow too slowly for the regression.

[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang amr_pkg.sv amr_ram_sp_model.sv amr_out_buffer.sv amr_out_buffer_formal.sv --top amr_out_buffer_formal
prep -top amr_out_buffer_formal
flatten
splitcells
opt -full -purge
wreduce
opt_clean -purge

[files]
../rtl/common/amr_pkg.sv
amr_ram_sp_model.sv
../rtl/back/amr_out_buffer.sv
amr_out_buffer_formal.sv
