#!/usr/bin/env bash
# ============================================================================
# run.sh : run every proof in formal/ and fail unless each one passes
# ============================================================================
set -uo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
out="${here}/../build/formal"
mkdir -p "${out}"
cd "${here}"

# First line of a log that tells why its job failed, for the tail of CI's log
cause() {
  { grep -m 1 -E "ERROR|Error|Assert failed|DONE \((FAIL|UNKNOWN|TIMEOUT|ERROR)|not found" "$1" \
      || tail -n 1 "$1"; } | sed -E 's/^(SBY|EQY) +[0-9:]+ \[[^]]*\] //'
}

# An undecided proof counts as a failure, like a counterexample.
status=0
for job in *.sby; do
  name="${job%.sby}"
  rm -rf "${out:?}/${name}" "${out:?}/${name}"_*
  # Every task of the file must end in a pass
  if sby -f "${job}" --prefix "${out}/${name}" > "${out}/${name}.log" 2>&1 \
     && grep -q "DONE (PASS" "${out}/${name}.log" \
     && ! grep "DONE (" "${out}/${name}.log" | grep -vq "DONE (PASS"; then
    echo "PASS  ${name}"
  else
    echo "FAIL  ${name}  (build/formal/${name}.log: $(cause "${out}/${name}.log"))"
    status=1
  fi
done
# Equivalence proofs of mutants
for job in *.eqy; do
  name="${job%.eqy}"
  rm -rf "${out:?}/${name}"
  if eqy -f "${job}" -d "${out}/${name}" > "${out}/${name}.log" 2>&1 \
     && grep -q "DONE (PASS" "${out}/${name}.log"; then
    echo "PASS  ${name}"
  else
    echo "FAIL  ${name}  (build/formal/${name}.log: $(cause "${out}/${name}.log"))"
    status=1
  fi
done
exit "${status}"
