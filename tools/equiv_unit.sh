#!/usr/bin/env bash
# ============================================================================
# equiv_unit.sh : eqcheck of one unit netlist against its RTL
# ============================================================================
# Usage: tools/equiv_unit.sh UNIT NETLIST RTL_LIST WORK_DIR HINTS_DIR|- LIBS...
# Run from the repository root. EQ_WALL_S and EQ_THREADS set the budget, and
# EQ_CLOCKS names every clock input that a unit may have.
set -uo pipefail

unit=$1
netlist=$2
rtl_list=$3
work=$4
hints=$5
shift 5
libs=("$@")

wall=${EQ_WALL_S:-1800}
clock_names=${EQ_CLOCKS:-clk}
threads=${EQ_THREADS:-2}

# The result line goes to result.txt and to the terminal. Every verdict but
# proved fails the unit.
finish() {
    local verdict=$1 detail=$2
    printf '%-14s %-16s %s\n' "$unit" "$verdict" "$detail" | tee "$work/result.txt"
    [[ $verdict == proved ]]
}

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
# eqcheck refuses inputs in its working folder and paths through links, so
# the real work folder holds copies one folder below it.
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)

for tool in gatesyn eqcheck; do
    command -v $tool >/dev/null || { finish "not run" "$tool is not installed"; exit 1; }
done
[[ -s $netlist ]] || { finish "missing" "no netlist at $netlist"; exit 1; }
[[ -s $rtl_list ]] || { finish "missing" "no RTL list at $rtl_list"; exit 1; }
for lib in "${libs[@]}"; do
    [[ -s $lib ]] || { finish "missing" "no library at $lib"; exit 1; }
done
grep -q "^module $unit\b" "$netlist" \
    || { finish "missing" "$netlist has no module $unit"; exit 1; }

cp "$netlist" "$work/in/net.v"
hint_word=""
if [[ $hints != - ]]; then
    [[ -f $hints/hints.lec ]] || { finish "missing" "no hints.lec in $hints"; exit 1; }
    cp -rL "$hints" "$work/in/hints"
    hint_word="hints: ['in/hints']"
fi

# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------
lib_words=()
for lib in "${libs[@]}"; do
    lib_words+=(--lib "$lib")
done
if ! gatesyn ref --top "$unit" "${lib_words[@]}" --findings "$work/in/ref.findings" \
        -o "$work/in/ref.v" -f "$rtl_list" >"$work/ref.log" 2>&1; then
    tail -n 20 "$work/ref.log" | sed 's/^/    /'
    finish "not run" "the reference was not written, see $work/ref.log"
    exit 1
fi

# Unknowns of the reference are free, so the netlist must agree whatever an
# x holds. An x source in the RTL (x, z, undriven nets, case pragmas) fails
# the run with its findings listed, and there is no fallback to dont_care.
golden_x=free
if grep -q -E '^(x|z|undriven|full_case|parallel_case) ' "$work/in/ref.findings"; then
    grep -E '^(x|z|undriven|full_case|parallel_case) ' "$work/in/ref.findings" | sed 's/^/    /'
    finish "x source" "the reference has unknown values, see $work/in/ref.findings"
    exit 1
fi
if grep -q -E '^(stop|latch) ' "$work/in/ref.findings"; then
    grep -E '^(stop|latch) ' "$work/in/ref.findings" | sed 's/^/    /'
    finish "not run" "the reference has findings that stop the check"
    exit 1
fi

# Clocks of the unit, those of EQ_CLOCKS among the inputs of the reference
clocks=""
for name in $clock_names; do
    if grep -q -E "^ *input +$name;" "$work/in/ref.v"; then
        clocks="$clocks${clocks:+, }'$name'"
    fi
done

# ----------------------------------------------------------------------------
# Job
# ----------------------------------------------------------------------------
{
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    printf "liberty_files: ["
    separator=""
    for lib in "${libs[@]}"; do
        printf "%s'%s'" "$separator" "$(cd "$(dirname "$lib")" && pwd -P)/$(basename "$lib")"
        separator=", "
    done
    echo "]"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    [[ -n $clocks ]] && echo "clock: [$clocks]"
    [[ -n $hint_word ]] && echo "$hint_word"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
    echo "threads: $threads"
    echo "budget_wall_s: $wall"
} >"$work/job.yaml"

# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------
# Exit 0 is the only pass: 1 is a difference, 2 no answer within the budget,
# 3 to 5 a refused input or a failed run.
start=$(date +%s)
status=0
(cd "$work" && timeout --kill-after=60 $((wall + 300)) eqcheck --config job.yaml) \
    >"$work/run.log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
verdict_line=$(grep -o 'Verdict: .*' "$work/run.log" | tail -n 1 | cut -c10-130)

case $status in
    0)       finish proved "${seconds} s, golden_x $golden_x${hint_word:+, hints from $hints}" ;;
    1)       finish "not equivalent" "${seconds} s, see $work/eqcheck.log" ;;
    2)       finish undecided "${seconds} s, $verdict_line" ;;
    124|137) finish "time-out" "${seconds} s, wall-clock limit" ;;
    *)       finish "not run" "exit $status after ${seconds} s, $verdict_line" ;;
esac
