rtl/common/amr_pkg.sv
rtl/common/amr_math_pkg.sv
rtl/common/amr_seq_pkg.sv
rtl/common/amr_ram_pkg.sv
rtl/common/amr_reset_sync.sv
rtl/common/amr_reset_release.sv
rtl/common/amr_ram_sp_macro.sv
rtl/common/amr_ram_rf_macro.sv
rtl/common/amr_ram_sp.sv
rtl/common/amr_ram_1r1w.sv
rtl/common/amr_secded_enc.sv
rtl/common/amr_secded_dec.sv
rtl/common/amr_cordic_pkg.sv
rtl/common/amr_cordic_vec.sv
rtl/common/amr_cordic_rot.sv
rtl/common/amr_recip.sv
rtl/common/amr_corr_sincos_table.sv
rtl/common/amr_sqrt.sv
rtl/common/amr_fifo.sv
