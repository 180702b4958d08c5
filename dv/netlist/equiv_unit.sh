#!/bin/bash
# ============================================================================
# equiv_unit.sh : sequential equivalence of one unit's netlist and RTL
# ============================================================================
# Usage: equiv_unit.sh <unit> <netlist> <work folder> <timeout in s> <file list>
# Run from the repository root. The unit may be a layout partition. Prints one
# result line starting with "equiv: <unit>" and exits with 0 only when the
# netlist is proved equal and every changed netlist is found different.

set -u
unit=$1
netlist=$2
dir=$3
limit=$4
file_list=$5

# Blocks whose cells get a changed netlist of their own
inner_modules="dsl_crc32"

# Changed cells tried in turn when one is masked
mutant_tries=3

fail() {
  echo "equiv: $unit FAIL, $*"
  exit 1
}

rm -rf "$dir" && mkdir -p "$dir"
start=$(date +%s)

# ----------------------------------------------------------------------------
# Configuration
# ----------------------------------------------------------------------------
# The module and the cut of a layout partition come from its flow
# configuration, read by make as the flow reads it. A unit without one is its
# own module, uncut.
top=$unit
keep=
cut=
config=$(ls "syn/units/$unit.mk" "syn/parts/$unit.mk" 2> /dev/null | head -n 1)
if [ -n "$config" ]; then
  settings=$(printf '%s\n' "include $config" \
      '$(info top=$(DESIGN_NAME))' '$(info keep=$(DSL_PART_KEEP))' '$(info cut=$(DSL_PART_CUT))' \
      'equiv-config: ;@:' \
    | env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -s -f - equiv-config) \
    || fail "$config was not read"
  top=$(sed -n 's/^top=//p' <<< "$settings")
  keep=$(sed -n 's/^keep=//p' <<< "$settings")
  cut=$(sed -n 's/^cut=//p' <<< "$settings")
  [ -n "$top" ] || fail "$config sets no DESIGN_NAME"
fi
unset DSL_PART_KEEP DSL_PART_CUT
[ -z "$keep" ] || export DSL_PART_KEEP=$keep
[ -z "$cut" ] || export DSL_PART_CUT=$cut
if [ "$top" != "$unit" ]; then
  echo "equiv: $unit is $top${keep:+ keeping $keep}${cut:+ without $cut}"
fi

# ----------------------------------------------------------------------------
# Changed netlists
# ----------------------------------------------------------------------------
# One AND gate is made an OR outside the inner blocks, and one inside each inner
# block that the unit contains. An inner block is found by its module in a
# hierarchical netlist, or by its instance path in flop names once flattened.
DSL_FILELIST=$file_list DSL_UNIT=$top DSL_MODULE_LIST=$dir/rtl_modules.txt \
  yosys -q -l "$dir/rtl_modules.log" -c dv/netlist/equiv_rtl.tcl > /dev/null 2>&1 \
  || { tail -n 20 "$dir/rtl_modules.log"; fail "the RTL was not read"; }
rtl_modules=$(cat "$dir/rtl_modules.txt")

mutants=(logic)
outside_args=(--outside)
declare -A inner_args
for module in $inner_modules; do
  paths=$(sed -n "s/^ *$module\\\$$top\\.//p" <<< "$rtl_modules")
  [ -n "$paths" ] || continue
  if grep -qE "^module \\\\?$module[$]" "$netlist"; then
    inner_args[$module]="--inside $module"
  else
    inner_args[$module]=$(printf -- "--inside-path %s. " $paths)
  fi
  outside_args+=(${inner_args[$module]})
  mutants+=("$module")
done

make_mutant() {
  local name=$1 skip=$2 select change
  if [ "$name" = logic ]; then
    select=("${outside_args[@]}")
  else
    select=(${inner_args[$name]})
  fi
  change=$(python3 dv/netlist/equiv_mutant.py "$netlist" "$dir/$name.v" "${select[@]}" --skip "$skip") \
    || fail "no AND gate of the $name logic to change"
  echo "equiv: $unit $name change: $change"
}

# ----------------------------------------------------------------------------
# Miters
# ----------------------------------------------------------------------------
build_miters() {
  DSL_FILELIST=$file_list DSL_UNIT=$top DSL_NETLISTS="$*" DSL_EQUIV_DIR=$dir \
    yosys -q -l "$dir/miter_${1}.log" -c dv/netlist/equiv.tcl > /dev/null 2>&1 \
    || { tail -n 20 "$dir/miter_${1}.log"; fail "the miters were not built"; }
}

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
# The XOR trees are rebuilt in one order first, because SAT sweeping cannot
# match the CRC matrix of the RTL with its synthesized form. Signal
# correspondence (&scorr) then merges the matching flops and gates, a short
# BMC looks for a difference, and dprove proves the reduced miter. dprove
# alone took minutes in its own first steps, and its BMC missed changes in
# the CRC that bmc3 finds in frame 4.
prove() {
  local run=$1 run_dir=$dir/$1
  python3 dv/netlist/equiv_xor.py "$run_dir/miter.aig" "$run_dir/miter_xor.aig" > "$run_dir/xor.log" \
    || fail "the XOR trees of the $run miter were not rebuilt"

  local timer=()
  if [ -x /usr/bin/time ]; then
    timer=(/usr/bin/time -o "$run_dir/dprove.time" -f "%e s, peak memory %M kB")
  fi
  local status=0
  (cd "$run_dir" && timeout "$limit" "${timer[@]}" yosys-abc \
    -c "read_aiger miter_xor.aig; &get; &scorr; &put; bmc3 -F 8 -C 20000 -T 60; dprove" \
    > dprove.log 2>&1) || status=$?
  if [ $status -eq 124 ]; then
    verdict="not finished in $limit s"
  elif [ $status -ne 0 ]; then
    tail -n 20 "$run_dir/dprove.log"
    fail "yosys-abc failed on the $run miter"
  elif grep -q "was asserted in frame" "$run_dir/dprove.log"; then
    verdict="different, $(grep -m 1 -o "asserted in frame [0-9]*" "$run_dir/dprove.log")"
  elif grep -q "^The network has no latches" "$run_dir/dprove.log"; then
    # Where &scorr merges every flop, dprove checks the combinational rest
    # alone and reports whether the miter output can be set at all.
    case $(grep -E -m 1 -o '^(UNSATISFIABLE|SATISFIABLE|UNDECIDED)' "$run_dir/dprove.log") in
      UNSATISFIABLE) verdict=equal ;;
      SATISFIABLE) verdict=different ;;
      UNDECIDED) verdict=undecided ;;
      *) verdict="no verdict" ;;
    esac
  else
    verdict=$(grep -E '^Networks are' "$run_dir/dprove.log" | tail -n 1 | sed 's/ *Time =.*//')
    case ${verdict,,} in
      "networks are equivalent"*) verdict=equal ;;
      "networks are not equivalent"*) verdict=different ;;
      "networks are undecided"*) verdict=undecided ;;
      *) verdict="no verdict" ;;
    esac
  fi
  spent=$(cat "$run_dir/dprove.time" 2> /dev/null || echo "time not measured")
  echo "equiv: $unit $run: $verdict ($spent)"
}

for name in "${mutants[@]}"; do
  make_mutant "$name" 0
done
runs=(netlist "$netlist")
for name in "${mutants[@]}"; do
  runs+=("$name" "$dir/$name.v")
done
build_miters "${runs[@]}"

prove netlist
case $verdict in
  equal) ;;
  undecided) fail "the proof ended undecided" ;;
  "not finished"*) fail "the proof did not finish in $limit s" ;;
  *) fail "the netlist is not proved equal to the RTL" ;;
esac

# A change can be masked in every reachable state, so the next candidate is
# tried before the changed netlist counts as not found.
for name in "${mutants[@]}"; do
  for ((try = 1; try <= mutant_tries; try++)); do
    if [ $try -gt 1 ]; then
      make_mutant "$name" $((try - 1))
      build_miters "$name" "$dir/$name.v"
    fi
    prove "$name"
    case $verdict in
      different*) continue 2 ;;
    esac
  done
  fail "no changed netlist of the $name logic was found different, so the proof shows nothing there"
done

echo "equiv: $unit PASS, equal to its RTL, every changed netlist found different, $(($(date +%s) - start)) s"
