rtl/front/amr_dly_marker_queue.sv
rtl/front/amr_delay_line.sv
rtl/front/amr_corr_matrix.sv
rtl/front/amr_corr_nco.sv
rtl/front/amr_corr_rotate.sv
rtl/front/amr_corrector.sv
rtl/front/amr_symbol_align.sv
