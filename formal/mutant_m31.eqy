# ============================================================================
# mutant_m31.eqy : error-log priority loop against its mutant
# ============================================================================

# The mutant starts the loop two types past the last one, so it reads two
# bits above pending_q. Undefined bits are set to zero in both designs,
# because the simulator never takes a branch on such a bit.
# Run from formal/ with the work directory under build/.

[gold]
read_slang ../rtl/ctrl/amr_regs_log.sv --top amr_regs_log
prep -top amr_regs_log
setundef -zero

[gate]
! mkdir -p ../build/formal && sed 's/for (int i = TYPES - 1; i >= 0; i--) begin/for (int i = TYPES + 1; i >= 0; i--) begin/' ../rtl/ctrl/amr_regs_log.sv > ../build/formal/mutant_m31.sv && grep -q 'i = TYPES + 1;' ../build/formal/mutant_m31.sv
read_slang ../build/formal/mutant_m31.sv --top amr_regs_log
prep -top amr_regs_log
setundef -zero

[strategy sby]
use sby
depth 4
engine smtbmc yices
