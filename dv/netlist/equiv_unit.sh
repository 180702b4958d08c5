#!/bin/bash
# ============================================================================
# equiv_unit.sh : sequential equivalence of one unit's netlist and RTL
# ============================================================================
# Usage: equiv_unit.sh <unit> <netlist> <work folder> <timeout in s> <file list>
# Run from the repository root. The unit may be a layout partition. Prints one
# result line starting with "equiv: <unit>" and exits with 0 only when the
# netlist is proved equal and, in every group of changed netlists, one is
# found different.

set -u
unit=$1
netlist=$2
dir=$3
limit=$4
file_list=$5

# Blocks whose cells get a changed netlist of their own
inner_modules="dsl_crc32"

# Changed cells: candidates per miter build, and how many each search takes
mutant_batch=8
bounded_tries=24
bounded_frames=64
bounded_seconds=60
full_tries=3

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

# Candidates <first> to <first + count - 1> of one group, as runs <group>.<n>
make_mutants() {
  local name=$1 first=$2 count=$3 select changes number change
  if [ "$name" = logic ]; then
    select=("${outside_args[@]}")
  else
    select=(${inner_args[$name]})
  fi
  made=()
  changes=$(python3 dv/netlist/equiv_mutant.py "$netlist" "$dir/$name.{}.v" "${select[@]}" \
    --first "$first" --count "$count") || return 1
  while read -r number change; do
    echo "equiv: $unit $name.$number change: $change"
    made+=("$name.$number")
  done <<< "$changes"
}

# ----------------------------------------------------------------------------
# Miters
# ----------------------------------------------------------------------------
# Arguments are pairs of run name and netlist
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
# correspondence (&scorr) then merges the matching flops and gates before
# each search. dprove alone took minutes in its own first steps, and its BMC
# missed changes in the CRC that bmc3 finds in frame 4.
run_abc() {
  local run=$1 step=$2 commands=$3 run_dir=$dir/$1
  if [ ! -f "$run_dir/miter_xor.aig" ]; then
    python3 dv/netlist/equiv_xor.py "$run_dir/miter.aig" "$run_dir/miter_xor.aig" > "$run_dir/xor.log" \
      || fail "the XOR trees of the $run miter were not rebuilt"
  fi

  local timer=()
  if [ -x /usr/bin/time ]; then
    timer=(/usr/bin/time -o "$run_dir/$step.time" -f "%e s, peak memory %M kB")
  fi
  abc_status=0
  (cd "$run_dir" && timeout "$limit" "${timer[@]}" yosys-abc \
    -c "read_aiger miter_xor.aig; &get; &scorr; &put; $commands" \
    > "$step.log" 2>&1) || abc_status=$?
  if [ $abc_status -ne 0 ] && [ $abc_status -ne 124 ]; then
    tail -n 20 "$run_dir/$step.log"
    fail "yosys-abc failed on the $run miter"
  fi
  spent=$(cat "$run_dir/$step.time" 2> /dev/null)
  [ -n "$spent" ] || spent="time not measured"
}

# Full search: a short BMC, then dprove
prove() {
  local run=$1 log=$dir/$1/dprove.log
  run_abc "$run" dprove "bmc3 -F 8 -C 20000 -T 60; dprove"
  if [ $abc_status -eq 124 ]; then
    verdict="not finished in $limit s"
  elif grep -q "was asserted in frame" "$log"; then
    verdict="different, $(grep -m 1 -o "asserted in frame [0-9]*" "$log")"
  elif grep -q "^The network has no latches" "$log"; then
    # Where &scorr merges every flop, dprove checks the combinational rest
    # alone and reports whether the miter output can be set at all.
    case $(grep -E -m 1 -o '^(UNSATISFIABLE|SATISFIABLE|UNDECIDED)' "$log") in
      UNSATISFIABLE) verdict=equal ;;
      SATISFIABLE) verdict=different ;;
      UNDECIDED) verdict=undecided ;;
      *) verdict="no verdict" ;;
    esac
  else
    verdict=$(grep -E '^Networks are' "$log" | tail -n 1 | sed 's/ *Time =.*//')
    case ${verdict,,} in
      "networks are equivalent"*) verdict=equal ;;
      "networks are not equivalent"*) verdict=different ;;
      "networks are undecided"*) verdict=undecided ;;
      *) verdict="no verdict" ;;
    esac
  fi
  echo "equiv: $unit $run: $verdict ($spent)"
}

# Bounded search only, for a changed netlist. A difference it finds is a
# real one, and finding none shows nothing.
bounded() {
  local run=$1 log=$dir/$1/bmc.log
  run_abc "$run" bmc "bmc3 -F $bounded_frames -C 20000 -T $bounded_seconds"
  if [ $abc_status -eq 124 ]; then
    verdict="not finished in $limit s"
  elif grep -q "was asserted in frame" "$log"; then
    verdict="different, $(grep -m 1 -o "asserted in frame [0-9]*" "$log")"
  else
    searched=$(grep -m 1 -o "No output asserted in [0-9]* frames" "$log" | grep -o "[0-9]\+")
    verdict="none found in ${searched:-0} frames"
  fi
  echo "equiv: $unit $run bounded: $verdict ($spent)"
}

# The miters of the netlist and of the first candidate of every group are
# built together, and those of later candidates a batch at a time.
runs=(netlist "$netlist")
declare -A first_runs
for name in "${mutants[@]}"; do
  make_mutants "$name" 1 1 || fail "no AND gate of the $name logic to change"
  first_runs[$name]="${made[*]}"
  for run in "${made[@]}"; do
    runs+=("$run" "$dir/$run.v")
  done
done
build_miters "${runs[@]}"

prove netlist
case $verdict in
  equal) ;;
  undecided) fail "the proof ended undecided" ;;
  "not finished"*) fail "the proof did not finish in $limit s" ;;
  *) fail "the netlist is not proved equal to the RTL" ;;
esac

# ----------------------------------------------------------------------------
# Search of the changed netlists
# ----------------------------------------------------------------------------
# Most state of dsl_lnk first changes after its reset quiet period and
# timers, about 2,000 cycles. dprove gives up on a change seen only there,
# and bmc3 reaches about 800 frames in 600 s. Every candidate therefore gets
# a bounded search of 64 frames first, which sees a change near the inputs
# or outputs within a few cycles, and the first one found different counts.
# The candidates are taken in turn, at most 24 of them and for the time
# limit in all. Only when none is found do the first three get the full
# search, which can find a difference at any depth.
found_runs=()
for name in "${mutants[@]}"; do
  found=
  tried=0
  search_start=$SECONDS
  batch=(${first_runs[$name]})
  while [ ${#batch[@]} -gt 0 ]; do
    for run in "${batch[@]}"; do
      bounded "$run"
      tried=$((tried + 1))
      case $verdict in
        different*) found=$run && break 2 ;;
      esac
      [ $((SECONDS - search_start)) -lt "$limit" ] || break 2
    done

    batch=()
    count=$((bounded_tries - tried < mutant_batch ? bounded_tries - tried : mutant_batch))
    if [ $count -gt 0 ] && make_mutants "$name" $((tried + 1)) $count; then
      runs=()
      for run in "${made[@]}"; do
        runs+=("$run" "$dir/$run.v")
      done
      build_miters "${runs[@]}"
      batch=("${made[@]}")
    fi
  done

  for ((number = 1; number <= full_tries; number++)); do
    [ -z "$found" ] && [ -f "$dir/$name.$number/miter.aig" ] || break
    prove "$name.$number"
    case $verdict in
      different*) found=$name.$number ;;
    esac
  done
  [ -n "$found" ] || fail "no changed netlist of the $name logic was found different, so the proof shows nothing there"
  found_runs+=("$found")
done

echo "equiv: $unit PASS, equal to its RTL, changed netlists ${found_runs[*]} found different, $(($(date +%s) - start)) s"
