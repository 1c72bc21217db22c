#!/usr/bin/env bash
# ============================================================================
# cocotb_poppy.sh : run one cocotb module on Poppy
# ============================================================================
# Usage: tools/cocotb_poppy.sh RUN_DIR TOPLEVEL MODULE TEST_DIR SOURCE_ARGS...
# Run from the repository root. SOURCE_ARGS are paths relative to the root.
set -euo pipefail

run_dir=$1
toplevel=$2
module=$3
test_dir=$4
shift 4

root=$(pwd)
seed=${SIM_SEED:-1}
limit=${SIM_TIMEOUT:-900}

# ----------------------------------------------------------------------------
# Run folder
# ----------------------------------------------------------------------------
# The folder links rtl/ and dv/ so that file lists written relative to the
# root resolve the same way there.
mkdir -p "$run_dir"
cd "$run_dir"
rm -f results.xml exit_status sim.log
ln -sfn "$root/rtl" rtl
ln -sfn "$root/dv" dv

# ----------------------------------------------------------------------------
# cocotb environment
# ----------------------------------------------------------------------------
python=$("${PYTHON:-python3}" -c 'import sys; print(sys.executable)')
vpi=$("$python" -m cocotb_tools.config --lib-name-path vpi icarus)
libpython=$("$python" -m cocotb_tools.config --libpython)
entry=$("$python" -m cocotb_tools.config --pygpi-entry-point)

export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$toplevel
export COCOTB_RESULTS_FILE=$PWD/results.xml
export COCOTB_RANDOM_SEED=$seed
export COCOTB_ANSI_OUTPUT=0
export PYGPI_PYTHON_BIN=$python
export GPI_USERS="$libpython;$entry"
export PYTHONPATH=$root/$test_dir:$root/dv/model${PYTHONPATH:+:$PYTHONPATH}

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
# A failed cocotb test still ends with exit code 0, so the results file is
# the verdict. A non-zero code comes from $error, a failed assertion, a
# compile error, a crash or the time-out, and is kept for the results check.
status=0
timeout --kill-after=30 "$limit" \
    poppy sim --timescale 1ns/1ps -vpi "$vpi" --seed "$seed" \
    --top "$toplevel" "$@" >sim.log 2>&1 || status=$?
echo "$status" >exit_status

if [[ $status -ne 0 || ! -s results.xml ]]; then
    echo "$module: simulator exit code $status, last lines of $run_dir/sim.log:"
    tail -n 25 sim.log | sed 's/^/    /'
else
    echo "$module: simulation done, see $run_dir/sim.log"
fi
