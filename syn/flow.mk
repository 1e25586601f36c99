# ============================================================================
# flow.mk : libraries and file lists of synthesis and layout
# ============================================================================

# ============================================================================
# Libraries
# ============================================================================

ASAP7_DIR      ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR  := $(ASAP7_DIR)/lib/NLDM

# Slow corner, regular threshold voltage
SLOW_CELL_LIBS := $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# Fast corner, for the corner report of the layout
FAST_CELL_LIBS := $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz

# Memory macros
MACROS         := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 \
                  fakeram7_128x64 fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 \
                  fakeram7_64x28 fakeram_256x128 fakeram_256x64 fakeram_512x8 \
                  fakeram_32x46 fakeram_64x20 fakeram_64x22 fakeregfile_128x64 \
                  fakeregfile_64x64 fakeregfile_32x46
MACRO_LIBS     := $(foreach macro,$(MACROS),$(ASAP7_LIB_DIR)/$(macro).lib)

# The same cells that the layout leaves out
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ============================================================================
# Blocks
# ============================================================================

# The file lists of a block, read after the common blocks. A block that is
# not named here is read from every list.
ALL_LISTS                     := rtl/front_a.f rtl/front_b.f rtl/est.f rtl/fft.f \
                                 rtl/back.f rtl/ctrl.f

UNIT_LISTS.amr_ofdm_rx        := rtl/amr_ofdm_rx.f
UNIT_LISTS.amr_input_cond     := rtl/front_a.f
UNIT_LISTS.amr_frame_detect   := rtl/front_a.f
UNIT_LISTS.amr_det_lag        := rtl/front_a.f
UNIT_LISTS.amr_det_xcorr      := rtl/front_a.f
UNIT_LISTS.amr_det_peak       := rtl/front_a.f
UNIT_LISTS.amr_det_sync       := rtl/front_a.f
UNIT_LISTS.amr_delay_line     := rtl/front_b.f
UNIT_LISTS.amr_corrector      := rtl/front_b.f
UNIT_LISTS.amr_corr_matrix    := rtl/front_b.f
UNIT_LISTS.amr_corr_nco       := rtl/front_b.f
UNIT_LISTS.amr_corr_rotate    := rtl/front_b.f
UNIT_LISTS.amr_symbol_align   := rtl/front_b.f
UNIT_LISTS.amr_iq_estimator   := rtl/fft.f rtl/est.f
UNIT_LISTS.amr_est_capture    := rtl/est.f
UNIT_LISTS.amr_est_bins       := rtl/est.f
UNIT_LISTS.amr_est_edge       := rtl/est.f
UNIT_LISTS.amr_est_ratio_lane := rtl/est.f
UNIT_LISTS.amr_est_post       := rtl/est.f
UNIT_LISTS.amr_est_noise      := rtl/est.f
UNIT_LISTS.amr_est_offset     := rtl/est.f
UNIT_LISTS.amr_est_checks     := rtl/est.f
UNIT_LISTS.amr_fft            := rtl/fft.f
UNIT_LISTS.amr_fft_core       := rtl/fft.f
UNIT_LISTS.amr_fft_butterfly  := rtl/fft.f
UNIT_LISTS.amr_fft_rotate     := rtl/fft.f
UNIT_LISTS.amr_fft_dft8       := rtl/fft.f
UNIT_LISTS.amr_fft_obuf       := rtl/fft.f
UNIT_LISTS.amr_fft_order      := rtl/fft.f
UNIT_LISTS.amr_channel_est    := rtl/back.f
UNIT_LISTS.amr_ch_front       := rtl/back.f
UNIT_LISTS.amr_ch_noise       := rtl/back.f
UNIT_LISTS.amr_ch_distortion  := rtl/back.f
UNIT_LISTS.amr_ch_refresh     := rtl/back.f
UNIT_LISTS.amr_ch_align       := rtl/back.f
UNIT_LISTS.amr_ch_lookup      := rtl/back.f
UNIT_LISTS.amr_ch_delay       := rtl/back.f
UNIT_LISTS.amr_ch_smooth      := rtl/back.f
UNIT_LISTS.amr_ch_store       := rtl/back.f
UNIT_LISTS.amr_equalizer      := rtl/back.f
UNIT_LISTS.amr_eq_pilot       := rtl/back.f
UNIT_LISTS.amr_eq_fine        := rtl/back.f
UNIT_LISTS.amr_eq_evm_sum     := rtl/back.f
UNIT_LISTS.amr_eq_track       := rtl/back.f
UNIT_LISTS.amr_eq_rotate      := rtl/back.f
UNIT_LISTS.amr_eq_leakage     := rtl/back.f
UNIT_LISTS.amr_eq_ramp        := rtl/back.f
UNIT_LISTS.amr_eq_tone        := rtl/back.f
UNIT_LISTS.amr_eq_factor      := rtl/back.f
UNIT_LISTS.amr_demapper       := rtl/back.f
UNIT_LISTS.amr_dmp_llr        := rtl/back.f
UNIT_LISTS.amr_dmp_pack       := rtl/back.f
UNIT_LISTS.amr_out_buffer     := rtl/back.f
UNIT_LISTS.amr_frame_ctrl     := rtl/ctrl.f
UNIT_LISTS.amr_ctrl_header    := rtl/ctrl.f
UNIT_LISTS.amr_ctrl_state     := rtl/ctrl.f
UNIT_LISTS.amr_ctrl_sched     := rtl/ctrl.f
UNIT_LISTS.amr_ctrl_timing    := rtl/ctrl.f
UNIT_LISTS.amr_ctrl_account   := rtl/ctrl.f
UNIT_LISTS.amr_regs           := rtl/ctrl.f
UNIT_LISTS.amr_cordic_rot_ch  := rtl/common.f
UNIT_LISTS.amr_cordic_rot_eq  := rtl/common.f
UNIT_LISTS.amr_cordic_rot_back := rtl/common.f
UNIT_LISTS.amr_ch_delay_eq    := rtl/back.f
UNIT_LISTS.amr_eq_ramp_pilot  := rtl/back.f
UNIT_LISTS.amr_eq_ramp_rotate := rtl/back.f
UNIT_LISTS.amr_fft_bf2        := rtl/fft.f
UNIT_LISTS.amr_fft_bf3        := rtl/fft.f
UNIT_LISTS.amr_fft_bf4        := rtl/fft.f
UNIT_LISTS.amr_fft_bf5        := rtl/fft.f
UNIT_LISTS.amr_fft_bf6        := rtl/fft.f
UNIT_LISTS.amr_fft_bf7        := rtl/fft.f
UNIT_LISTS.amr_fft_bf8        := rtl/fft.f
UNIT_LISTS.amr_fft_rot2       := rtl/fft.f
UNIT_LISTS.amr_fft_rot3       := rtl/fft.f
UNIT_LISTS.amr_fft_rot4       := rtl/fft.f
UNIT_LISTS.amr_fft_rot1_est   := rtl/fft.f
UNIT_LISTS.amr_fft_rot2_est   := rtl/fft.f
UNIT_LISTS.amr_fft_rot3_est   := rtl/fft.f
UNIT_LISTS.amr_fft_rot4_est   := rtl/fft.f
UNIT_LISTS.amr_fft_dft8_est   := rtl/fft.f

# A block laid out at a reduced size, or at the parameters of its one
# user, names its top parameters as UNIT_PARAMETERS.<module> := NAME=VALUE ...
UNIT_PARAMETERS.amr_ch_smooth      := IN_W=21 SIDE_W=63 ERR_DROP=2

# A shared module laid out at the parameters of one user is given a run
# name of its own, which names the module in UNIT_MODULE.<name>.
UNIT_MODULE.amr_cordic_rot_ch      := amr_cordic_rot
UNIT_PARAMETERS.amr_cordic_rot_ch  := IN_W=20 ANG_W=16
UNIT_MODULE.amr_cordic_rot_eq      := amr_cordic_rot
UNIT_PARAMETERS.amr_cordic_rot_eq  := IN_W=16 ANG_W=16
UNIT_MODULE.amr_cordic_rot_back    := amr_cordic_rot
UNIT_PARAMETERS.amr_cordic_rot_back := IN_W=20 ANG_W=16 IN_FRAC=4 OUT_DROP=2
UNIT_MODULE.amr_ch_delay_eq        := amr_ch_delay
UNIT_PARAMETERS.amr_ch_delay_eq    := WIDTH=344 DELAY=61
UNIT_MODULE.amr_eq_ramp_pilot      := amr_eq_ramp
UNIT_PARAMETERS.amr_eq_ramp_pilot  := FIXED_STEPS=1 K_START=0
UNIT_MODULE.amr_eq_ramp_rotate     := amr_eq_ramp
UNIT_PARAMETERS.amr_eq_ramp_rotate := FIXED_STEPS=0 K_START=-561
UNIT_MODULE.amr_fft_bf2            := amr_fft_butterfly
UNIT_PARAMETERS.amr_fft_bf2        := DEPTH=64 IN_W=17 ROTATE=1
UNIT_MODULE.amr_fft_bf3            := amr_fft_butterfly
UNIT_PARAMETERS.amr_fft_bf3        := DEPTH=32 IN_W=19 ROTATE=0
UNIT_MODULE.amr_fft_bf4            := amr_fft_butterfly
UNIT_PARAMETERS.amr_fft_bf4        := DEPTH=16 IN_W=20 ROTATE=1
UNIT_MODULE.amr_fft_bf5            := amr_fft_butterfly
UNIT_PARAMETERS.amr_fft_bf5        := DEPTH=8 IN_W=19 ROTATE=0
UNIT_MODULE.amr_fft_bf6            := amr_fft_butterfly
UNIT_PARAMETERS.amr_fft_bf6        := DEPTH=4 IN_W=20 ROTATE=1
UNIT_MODULE.amr_fft_bf7            := amr_fft_butterfly
UNIT_PARAMETERS.amr_fft_bf7        := DEPTH=2 IN_W=19 ROTATE=0
UNIT_MODULE.amr_fft_bf8            := amr_fft_butterfly
UNIT_PARAMETERS.amr_fft_bf8        := DEPTH=1 IN_W=20 ROTATE=1
UNIT_MODULE.amr_fft_rot2           := amr_fft_rotate
UNIT_PARAMETERS.amr_fft_rot2       := IN_W=21 SHIFT=4 GUARD=2 TABLE=1
UNIT_MODULE.amr_fft_rot3           := amr_fft_rotate
UNIT_PARAMETERS.amr_fft_rot3       := IN_W=21 SHIFT=3 GUARD=2 TABLE=2
UNIT_MODULE.amr_fft_rot4           := amr_fft_rotate
UNIT_PARAMETERS.amr_fft_rot4       := IN_W=21 SHIFT=3 GUARD=3 TABLE=3

# The estimator's transform, with 18-bit multiplier operands
UNIT_MODULE.amr_fft_rot1_est       := amr_fft_rotate
UNIT_PARAMETERS.amr_fft_rot1_est   := IN_W=18 SHIFT=0 GUARD=0 TABLE=0 MUL_W=18
UNIT_MODULE.amr_fft_rot2_est       := amr_fft_rotate
UNIT_PARAMETERS.amr_fft_rot2_est   := IN_W=21 SHIFT=2 GUARD=0 TABLE=1 MUL_W=18
UNIT_MODULE.amr_fft_rot3_est       := amr_fft_rotate
UNIT_PARAMETERS.amr_fft_rot3_est   := IN_W=21 SHIFT=1 GUARD=0 TABLE=2 MUL_W=18
UNIT_MODULE.amr_fft_rot4_est       := amr_fft_rotate
UNIT_PARAMETERS.amr_fft_rot4_est   := IN_W=21 SHIFT=1 GUARD=1 TABLE=3 MUL_W=18
UNIT_MODULE.amr_fft_dft8_est       := amr_fft_dft8
UNIT_PARAMETERS.amr_fft_dft8_est   := MUL_W=18

# ============================================================================
# Release layout
# ============================================================================

# The runs of a plain make pnr, largest first so that the long runs start
# early.
PNR_UNITS := amr_det_peak amr_eq_rotate amr_det_xcorr amr_fft_obuf \
             amr_input_cond amr_det_lag amr_out_buffer amr_fft_rot4_est \
             amr_est_ratio_lane amr_fft_rot4 amr_eq_tone amr_ch_store \
             amr_delay_line amr_eq_fine amr_fft_rot2_est amr_corr_matrix \
             amr_fft_rot1_est amr_corr_rotate amr_ch_align amr_fft_rot3_est \
             amr_fft_rotate amr_dmp_llr amr_fft_rot2 amr_det_sync \
             amr_ch_distortion amr_fft_rot3 amr_est_noise amr_est_bins \
             amr_est_capture amr_frame_ctrl amr_eq_slip_cpe amr_ch_smooth \
             amr_ch_noise amr_corr_nco amr_cordic_rot_back amr_cordic_rot_ch \
             amr_fft_bf5 amr_eq_evm_sum amr_regs amr_fft_dft8_est \
             amr_dmp_pack amr_fft_dft8 amr_eq_factor amr_cordic_rot_eq \
             amr_fft_bf6 amr_cordic_vec amr_ch_lookup amr_fft_bf4 \
             amr_eq_track amr_fft_bf3 amr_fft_bf2 amr_fft_bf7 amr_fft_bf8 \
             amr_fft_butterfly amr_est_coef amr_ch_refresh amr_ch_delay_eq \
             amr_eq_ramp_rotate amr_symbol_align amr_est_passes amr_est_edge \
             amr_eq_ramp_pilot amr_est_checks amr_est_offset

unit_module = $(or $(UNIT_MODULE.$(1)),$(1))

unit_lists = rtl/common.f $(or $(UNIT_LISTS.$(1)),$(ALL_LISTS))
