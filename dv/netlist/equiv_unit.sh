#!/bin/bash
# ============================================================================
# equiv_unit.sh : sequential equivalence of one unit's netlist and RTL
# ============================================================================
# Usage: equiv_unit.sh <unit> <netlist> <work folder> <timeout in s> <file list>
# Run from the repository root. Prints one result line starting with
# "equiv: <unit>" and exits with 0 only when the netlist is proved equal and
# the netlist with one changed cell is found different.

set -u
unit=$1
netlist=$2
dir=$3
limit=$4
file_list=$5

fail() {
  echo "equiv: $unit FAIL, $*"
  exit 1
}

# ----------------------------------------------------------------------------
# Changed netlist
# ----------------------------------------------------------------------------
# The first BUFx2 or INVx1 that drives an output of the unit is swapped for
# the other, which flips that output in every state. The run on it must end "not equivalent".
# A change deep in the logic, such as an AND2 made an OR2, can sit behind a
# long counter where the bounded search of dprove does not reach it.
rm -rf "$dir" && mkdir -p "$dir/netlist" "$dir/mutant"
python3 - "$netlist" "$dir/mutant.v" "$unit" << 'EOF_PY' || fail "no BUFx2 or INVx1 drives an output of $unit"
import re, sys
text = open(sys.argv[1]).read()
top = re.search(r"^module\s+" + re.escape(sys.argv[3]) + r"\s*\(.*?^endmodule", text, re.MULTILINE | re.DOTALL)
ports = set(re.findall(r"^\s*output\s+(?:\[[^\]]*\]\s*)?(\w+)\s*;", top.group(0), re.MULTILINE)) if top else set()
swap = {"BUFx2": "INVx1", "INVx1": "BUFx2"}
single = re.compile(r"(BUFx2|INVx1)_ASAP7_75t_R(\s+\S+\s*\(\s*\.A\([^)]*\),\s*\.Y\((\w+)[^)]*\))")
match = next((m for m in single.finditer(text, top.start(), top.end()) if m.group(3) in ports), None) if top else None
if not match:
    sys.exit(1)
new = swap[match.group(1)]
open(sys.argv[2], "w").write(text[: match.start()] + new + "_ASAP7_75t_R" + match.group(2) + text[match.end() :])
print(f"equiv: changed cell {match.group(2).split('(')[0].strip()} driving {match.group(3)} from {match.group(1)} to {new}")
EOF_PY

# ----------------------------------------------------------------------------
# Miter and proof
# ----------------------------------------------------------------------------
# dprove runs under GNU time where it is installed, for its peak memory.
prove() {
  local run=$1 source=$2 run_dir=$dir/$1
  DSL_FILELIST=$file_list DSL_UNIT=$unit DSL_NETLIST=$source DSL_EQUIV_DIR=$run_dir \
    yosys -q -l "$run_dir/miter.log" -c dv/netlist/equiv.tcl > /dev/null 2>&1 \
    || { tail -n 20 "$run_dir/miter.log"; fail "the $run miter was not built"; }

  local timer=()
  if [ -x /usr/bin/time ]; then
    timer=(/usr/bin/time -o "$run_dir/dprove.time" -f "%e s, peak memory %M kB")
  fi
  local status=0
  (cd "$run_dir" && timeout "$limit" "${timer[@]}" yosys-abc -c "read_aiger miter.aig; dprove" \
    > dprove.log 2>&1) || status=$?
  if [ $status -eq 124 ]; then
    fail "the $run proof did not finish in $limit s"
  fi
  if [ $status -ne 0 ]; then
    tail -n 20 "$run_dir/dprove.log"
    fail "yosys-abc failed on the $run miter"
  fi
  verdict=$(grep -E '^Networks are' "$run_dir/dprove.log" | tail -n 1)
  spent=$(cat "$run_dir/dprove.time" 2>/dev/null || echo "time not measured")
  echo "equiv: $unit $run: ${verdict:-no verdict} ($spent)"
}

start=$(date +%s)
prove netlist "$netlist"
case $verdict in
  "Networks are equivalent"*) ;;
  "Networks are UNDECIDED"*) fail "the proof ended undecided" ;;
  *) fail "the netlist is not proved equal to the RTL" ;;
esac

prove mutant "$dir/mutant.v"
case $verdict in
  "Networks are not equivalent"*) ;;
  *) fail "the changed netlist was not found different, so the proof shows nothing" ;;
esac

echo "equiv: $unit PASS, equal to its RTL, changed netlist found different, $(($(date +%s) - start)) s"
