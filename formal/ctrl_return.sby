# Bounded return to SEARCH of the frame-controller states.
# k-induction of depth 24, which covers the watchdog limit of 12 cycles
# assumed in the wrapper plus the two cycles through LOST.

[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang -D FORMAL amr_pkg.sv amr_ctrl_state.sv amr_ctrl_state_formal.sv --top amr_ctrl_state_formal
prep -top amr_ctrl_state_formal

[files]
../rtl/common/amr_pkg.sv
../rtl/ctrl/amr_ctrl_state.sv
amr_ctrl_state_formal.sv
