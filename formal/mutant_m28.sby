# Header check against its M28 mutant, whose first-stage valid flag leaves
# reset set. The two verdict streams are proved equal by k-induction of
# depth 2, under the rule that every header after a reset starts with its
# first beat. The cover task reaches a passing verdict and the cycle in
# which the mutant differs. Without the rule the proof fails at step 6,
# which was checked by hand with -D NO_RULE.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
! sed -e 's/beat_valid_s1 <= 1.b0;/beat_valid_s1 <= 1'"'"'b1;/' -e 's/^module amr_ctrl_header$/module amr_ctrl_header_mutant/' amr_ctrl_header.sv > amr_ctrl_header_mutant.sv && grep -q "beat_valid_s1 <= 1'b1;" amr_ctrl_header_mutant.sv
prove: read_slang amr_pkg.sv amr_seq_pkg.sv amr_ctrl_header.sv amr_ctrl_header_mutant.sv amr_ctrl_header_m28_formal.sv --top amr_ctrl_header_m28_formal
cover: read_slang amr_pkg.sv amr_seq_pkg.sv amr_ctrl_header.sv amr_ctrl_header_mutant.sv amr_ctrl_header_m28_formal.sv --top amr_ctrl_header_m28_formal
prep -top amr_ctrl_header_m28_formal

[files]
../rtl/common/amr_pkg.sv
../rtl/common/amr_seq_pkg.sv
../rtl/ctrl/amr_ctrl_header.sv
amr_ctrl_header_m28_formal.sv
