#!/usr/bin/env bash
# Runs cocotb tests on Poppy against a synthesized netlist, four-state from X.
# Usage: tools/gate_sim.sh BUILD NETLIST OUTPUT_FOLDER MODULE.TEST...
# Each test gets a simulator run of its own. Poppy exits 0 when a cocotb test
# fails, so the results file of each run decides.
set -u

build=$1
netlist=$2
out=$3
shift 3

root=$PWD
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
if [ ! -f "$netlist" ]; then
  echo "gate-sim: no netlist at $netlist"
  echo "0 passed, 1 failed"
  exit 1
fi
if [ ! -d "$cells" ]; then
  echo "gate-sim: no ASAP7 cell models at '$cells' (FLOW_HOME)"
  echo "0 passed, 1 failed"
  exit 1
fi

rm -rf "$out"
mkdir -p "$out"
out=$(realpath "$out")

# FILE LIST
# The kit's RVT cell models, with no timing (-nospecify), the filler and tap
# shells, our behavioural views of the RAM macros, then the netlist.
{
  for model in "$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v"; do
    echo "$model"
  done
  echo "$root/syn/fakeram_models.sv"
  realpath "$netlist"
} > "$out/gate.f"

export COCOTB_TOPLEVEL=ndp_top
export TOPLEVEL_LANG=verilog
export COCOTB_REDUCED_LOG_FMT=1
export NDP_BUILD=$build
export PYTHONPATH=$root/dv:$root/dv/tests${PYTHONPATH:+:$PYTHONPATH}
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(cocotb-config --libpython);$(cocotb-config --pygpi-entry-point)"
vpi=$(cocotb-config --lib-name-path vpi icarus)

# RUNS
# No --x-initial and no -initreg: every flip-flop, latch and macro word
# starts at X.
summary=()
for selection in "$@"; do
  module=${selection%%.*}
  testcase=${selection#*.}
  run=$out/$selection
  mkdir -p "$run"
  start=$(date +%s)
  (cd "$run" && \
    COCOTB_TEST_MODULES=$module COCOTB_TEST_FILTER="(^|\\.)${testcase}\$" \
    COCOTB_RESULTS_FILE=$run/results.xml \
    poppy sim -f "$out/gate.f" --top ndp_top --seed 1 -nospecify \
      --timescale 1ns/1ps -vpi "$vpi" > sim.log 2>&1)
  status=$?
  summary+=("$selection $status $(( $(date +%s) - start ))")
done

python3 - "$out" "${summary[@]}" <<'PYTHON'
import os
import sys
import xml.etree.ElementTree as tree

out = sys.argv[1]
passed = failed = 0
for entry in sys.argv[2:]:
    selection, status, seconds = entry.split()
    run = os.path.join(out, selection)
    try:
        cases = list(tree.parse(os.path.join(run, "results.xml")).getroot().iter("testcase"))
    except (OSError, tree.ParseError) as error:
        cases = []
        print(f"gate-sim: {selection} left no results file ({error})")
    outcomes = [case.find("failure") is None and case.find("error") is None for case in cases]
    ok = len(outcomes) == 1 and all(outcomes) and status == "0"
    if len(outcomes) > 1:
        print(f"gate-sim: {selection} matched {len(outcomes)} tests")
    if status != "0":
        print(f"gate-sim: the simulator exited with {status} on {selection}")
    print(f"{'PASS' if ok else 'FAIL'} {selection} ({seconds} s), see {run}/sim.log")
    passed += ok
    failed += not ok
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed else 0)
PYTHON
