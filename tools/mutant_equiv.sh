#!/usr/bin/env bash
# ============================================================================
# mutant_equiv.sh : eqcheck proof of a mutant against the RTL
# ============================================================================
set -u -o pipefail

usage() {
  echo "usage: mutant_equiv.sh --top T --golden LIST --candidate LIST --work DIR" \
       "--lib FILE.. [--define NAME=VALUE..] [--mode MODE] [--wall S] [--threads N]" >&2
  exit 4
}

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
top="" golden="" candidate="" work="" mode=replace wall=600 threads=2
libs=() defines=()
while [ $# -gt 0 ]; do
  case "$1" in
    --top)       top=$2; shift 2 ;;
    --golden)    golden=$(realpath "$2"); shift 2 ;;
    --candidate) candidate=$(realpath "$2"); shift 2 ;;
    --work)      work=$2; shift 2 ;;
    --lib)       libs+=(--lib "$(realpath "$2")"); shift 2 ;;
    --define)    defines+=(-D "$2"); shift 2 ;;
    --mode)      mode=$2; shift 2 ;;
    --wall)      wall=$2; shift 2 ;;
    --threads)   threads=$2; shift 2 ;;
    *)           usage ;;
  esac
done
[ -n "$top" ] && [ -n "$golden" ] && [ -n "$candidate" ] && [ -n "$work" ] \
  && [ ${#libs[@]} -gt 0 ] || usage

# The checker refuses paths through links and inputs in its own folder
mkdir -p "$work"
work=$(realpath "$work")
rm -rf "$work/in"
mkdir -p "$work/in"
export TMPDIR=${TMPDIR:-/tmp}

# ----------------------------------------------------------------------------
# Reference of the unchanged RTL and netlist of the mutant
# ----------------------------------------------------------------------------
# The file lists name rtl/ from the repository root, so both runs start there
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 5

gatesyn ref --top "$top" "${libs[@]}" "${defines[@]}" \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" -f "$golden" \
  > "$work/ref.log" 2>&1 || { tail -n 5 "$work/ref.log"; exit 4; }

# A reference that holds x or undriven nets would need dont_care, which lets
# more pass, so such a reference is refused here
if grep -E '^(x|z|undriven|full_case|parallel_case|latch|stop) ' "$work/in/findings.txt"; then
  echo "mutant_equiv: the reference has findings that the proof does not take" >&2
  exit 4
fi

gatesyn --top "$top" "${libs[@]}" "${defines[@]}" --same-polarity \
  --stages "$work/in/stages" --threads "$threads" -o "$work/in/net.v" \
  -f "$candidate" > "$work/synth.log" 2>&1 || { tail -n 5 "$work/synth.log"; exit 3; }

# ----------------------------------------------------------------------------
# Job and check
# ----------------------------------------------------------------------------
lib_list=$(for ((i = 1; i < ${#libs[@]}; i += 2)); do printf "'%s', " "${libs[i]}"; done)
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [${lib_list%, }]"
  echo "mode: $mode"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['i_clk']"
  echo "hints: ['in/stages']"
  echo "threads: $threads"
  echo "budget_wall_s: $wall"
  echo "report_json: 'report.json'"
  echo "log_file: 'equiv.log'"
} > "$work/job.yaml"

cd "$work" || exit 5
eqcheck --config job.yaml > run.log 2>&1
status=$?
grep -h 'Verdict' run.log | tail -n 1
exit $status
