#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# equiv.sh : proves one routed unit netlist equal to its RTL
# ----------------------------------------------------------------------------

# Usage: tools/equiv.sh UNIT NETLIST STAGES OUT FILES.f INCLUDE MACROS.txt MODELS
# Runs from the repository root. MODELS is the folder of the macro models,
# which give the pins of the black boxes. Writes OUT/result (PASS or FAIL
# with the reason) and exits 0 only on a proof.

set -uo pipefail

unit=$1
netlist=$2
stages=$3
out=$4
files=$5
include=$6
macro_list=$7
models=$8

lib_dir="${FLOW_HOME}/platforms/asap7/lib/NLDM"
wall_seconds="${EQUIV_WALL:-1800}"

fail() {
  echo "FAIL ${unit}: $1" | tee "${out}/result"
  exit 1
}

rm -rf "${out}"
mkdir -p "${out}/in"
out=$(realpath "${out}")

# ============================================================================
# Inputs
# ============================================================================

# The checker refuses inputs in its working folder and paths through links,
# so real copies go one folder below it.
[ -f "${netlist}" ] || fail "no netlist ${netlist}"
[ -d "${stages}" ] || fail "no synthesis stages ${stages}"
cp "$(realpath "${netlist}")" "${out}/in/${unit}.v"
cp -r "$(realpath "${stages}")" "${out}/in/stages"

# Macros are black boxes, compared at their pins.
boxes=()
for macro in $(sed -e 's/#.*//' "${macro_list}"); do
  boxes+=("${models}/${macro}.sv" --blackbox "${macro}")
done

if ! gatesyn ref --top "${unit}" -I "${include}" -f "${files}" "${boxes[@]}" \
       -o "${out}/in/ref.v" --findings "${out}/in/findings.txt" > "${out}/ref.log" 2>&1; then
  fail "reference not written, see ${out}/ref.log"
fi

# A latch, three-state net or refused reference stops the check. An x of the
# RTL (a constant x, a unique case) lets the netlist take any value there,
# as synthesis may, and the result says so.
if grep -E -q '^(z|latch|stop) ' "${out}/in/findings.txt"; then
  fail "the reference has findings that the check cannot take, see ${out}/in/findings.txt"
fi
golden_x=free
note=""
dont_cares=$(grep -E '^(x|undriven|full_case|parallel_case) ' "${out}/in/findings.txt" | tr '\n' ';')
if [ -n "${dont_cares}" ]; then
  golden_x=dont_care
  note=", with the x of the RTL as don't care (${dont_cares%;})"
fi

libraries=""
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
             OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
             SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libraries="${libraries}${libraries:+, }'${lib_dir}/asap7sc7p5t_${group}'"
done

# ============================================================================
# Job
# ============================================================================

cat > "${out}/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/${unit}.v', 'in/ref.v.boxes']
verilog_design1_top: '${unit}'
verilog_design2_top: '${unit}'
liberty_files: [${libraries}]
mode: replace
golden_x: ${golden_x}
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: ${wall_seconds}
report_json: 'report.json'
log_file: 'check.log'
EOF

start=${SECONDS}
(cd "${out}" && eqcheck --config job.yaml > run.log 2>&1)
status=$?
seconds=$((SECONDS - start))
verdict=$(grep -m1 -o 'Verdict: .*' "${out}/run.log" | cut -c1-160)

# Only exit 0 is a proof: 1 is a difference, 2 no answer, 3 to 5 a refusal.
case ${status} in
  0) echo "PASS ${unit}: equivalent in ${seconds} s${note}" | tee "${out}/result" ;;
  1) fail "not equivalent after ${seconds} s, ${verdict:-see ${out}/run.log}" ;;
  2) fail "no answer after ${seconds} s, ${verdict:-see ${out}/run.log}" ;;
  *) fail "exit ${status} after ${seconds} s, see ${out}/run.log" ;;
esac
