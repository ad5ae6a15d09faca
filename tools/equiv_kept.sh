#!/usr/bin/env bash
# ============================================================================
# equiv_kept.sh : eqcheck proof of a routed unit in kept modules
# ============================================================================
set -u -o pipefail

usage() {
  echo "usage: equiv_kept.sh --unit U --channels N --keep 'M..' --netlist FILE" \
       "--synth DIR --work DIR --list FILE --lib FILE.. [--wall S] [--threads N]" >&2
  exit 4
}

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
unit="" channels="" keep="" netlist="" synth="" work="" list="" wall=3600 threads=2
libs=()
while [ $# -gt 0 ]; do
  case "$1" in
    --unit)     unit=$2; shift 2 ;;
    --channels) channels=$2; shift 2 ;;
    --keep)     keep=$2; shift 2 ;;
    --netlist)  netlist=$(realpath "$2"); shift 2 ;;
    --synth)    synth=$(realpath "$2"); shift 2 ;;
    --work)     work=$2; shift 2 ;;
    --list)     list=$(realpath "$2"); shift 2 ;;
    --lib)      libs+=("$(realpath "$2")"); shift 2 ;;
    --wall)     wall=$2; shift 2 ;;
    --threads)  threads=$2; shift 2 ;;
    *)          usage ;;
  esac
done
[ -n "$unit" ] && [ -n "$channels" ] && [ -n "$keep" ] && [ -n "$netlist" ] \
  && [ -n "$synth" ] && [ -n "$work" ] && [ -n "$list" ] && [ ${#libs[@]} -gt 0 ] || usage

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$work"
work=$(realpath "$work")
rm -f "$work/exit_code" "$work/jobs.txt"
export TMPDIR=${TMPDIR:-/tmp}

lib_options=()
for lib in "${libs[@]}"; do
  lib_options+=(--lib "$lib")
done
lib_list=$(printf "'%s', " "${libs[@]}")

# ----------------------------------------------------------------------------
# Netlist in parts
# ----------------------------------------------------------------------------
# The top keeps the instances of the kept modules as boxes, and each kept
# module is proved once from its own definition in the same netlist
mkdir -p "$work/parts"
python3 "$root/pnr/split_netlist.py" "$netlist" --top "$unit" --keep $keep \
  --out "$work/parts" > "$work/split.log" 2>&1 || { cat "$work/split.log"; exit 4; }

# $1 job name and top, $2 netlist part, $3 stages of the synthesis run of that
# part, then the modules that the reference reads as boxes
run_job() {
  local name=$1 part=$2 stages=$3
  shift 3
  local folder="$work/$name"
  rm -rf "$folder"
  mkdir -p "$folder/in"
  cp "$part" "$folder/in/net.v"

  local box_options=()
  for box in "$@"; do
    box_options+=(--blackbox "$box")
  done
  (cd "$root" && gatesyn ref --top "$name" -D "MBF_NUM_CHANNELS=$channels" "${lib_options[@]}" \
     "${box_options[@]}" --findings "$folder/in/findings.txt" -o "$folder/in/ref.v" -f "$list") \
    > "$folder/ref.log" 2>&1 || { tail -n 5 "$folder/ref.log"; return 4; }

  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$name'"
    echo "verilog_design2_top: '$name'"
    echo "liberty_files: [${lib_list%, }]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['i_clk']"
    echo "hints: ['in/stages']"
    echo "threads: $threads"
    echo "budget_wall_s: $wall"
    echo "report_json: 'report.json'"
    echo "log_file: 'equiv.log'"
  } > "$folder/job.yaml"
  cp -r "$stages" "$folder/in/stages" || return 4

  (cd "$folder" && /usr/bin/time -f 'wall_s %e\npeak_kb %M' -o usage.txt \
     eqcheck --config job.yaml > run.log 2>&1)
}

# ----------------------------------------------------------------------------
# Jobs
# ----------------------------------------------------------------------------
# Every job runs, and the first code that is not 0 is the unit's
status=0
for module in $keep; do
  run_job "$module" "$work/parts/$module.v" "$synth/$module/stages"
  code=$?
  echo "$module $code" >> "$work/jobs.txt"
  grep -h 'Verdict' "$work/$module/run.log" | tail -n 1
  [ $status -ne 0 ] || status=$code
done

run_job "$unit" "$work/parts/$unit.v" "$synth/stages" $keep
code=$?
echo "$unit $code" >> "$work/jobs.txt"
grep -h 'Verdict' "$work/$unit/run.log" | tail -n 1
[ $status -ne 0 ] || status=$code

echo $status > "$work/exit_code"
exit 0
