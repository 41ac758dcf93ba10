#!/bin/sh
# Proves a build unit by unit. Each row of the unit list is synthesized alone
# by tools/synth.sh, with its stages, and proved against the RTL by
# tools/eq.sh within the row's own budget. The units a row names after its
# budget stay black boxes in both designs, so that row proves only the logic
# around them. The step fails unless every row proves. The settings come in
# the environment (tools/eq.mk).

set -u
build=$EQ_BUILD
work=$EQ_WORK
list=$EQ_UNIT_LIST

fail() {
  echo "equivalence $build: FAILED, $1"
  exit 1
}

[ -f "$list" ] || fail "$list is missing"
mkdir -p "$work"
work=$(cd "$work" && pwd -P)
summary=$work/summary.txt
rm -f "$summary.errors"
rows=$(sed -e 's/#.*//' "$list" | awk 'NF')
[ -n "$rows" ] || fail "$list names no unit"
if [ -n "${EQ_ONLY:-}" ]; then
  rows=$(echo "$rows" | awk -v only=" $EQ_ONLY " 'index(only, " " $1 " ")')
  [ -n "$rows" ] || fail "no row of $list is named in EQ_ONLY ($EQ_ONLY)"
fi

printf '%-20s %-12s %8s %8s %8s  %s\n' unit result cells "synth s" "proof s" boxes > "$summary"
status=0
echo "$rows" | while read -r unit budget boxes; do
  case $budget in
    ''|*[!0-9]*) echo "$unit: budget '$budget' is not a number of seconds" >> "$summary.errors"; continue ;;
  esac
  folder=$work/$unit
  rm -rf "$folder"
  mkdir -p "$folder"
  if [ "$unit" = ptr_top ]; then
    sdc=$EQ_TOP_SDC
  else
    sdc=$EQ_UNIT_SDC
  fi

  echo "equivalence $build: $unit, synthesis"
  start=$(date +%s)
  SYN_TOP=$unit SYN_BOXES=$boxes SYN_OUT=$folder/synth SYN_SDC=$sdc sh tools/synth.sh \
    > "$folder/synth.out" 2>&1
  synth_status=$?
  synth_seconds=$(( $(date +%s) - start ))
  cells=$(sed -n 's/^cells  *\([0-9]*\)$/\1/p' "$folder/synth/summary.txt" 2>/dev/null)
  if [ $synth_status -ne 0 ]; then
    tail -n 5 "$folder/synth.out"
    printf '%-20s %-12s %8s %8d %8s  %s\n' "$unit" "no netlist" "-" "$synth_seconds" "-" "$boxes" \
      >> "$summary"
    continue
  fi

  echo "equivalence $build: $unit, $cells cells, proof within $budget s"
  start=$(date +%s)
  EQ_TOP=$unit EQ_BOXES=$boxes EQ_NETLIST=$folder/synth/$unit.v EQ_STAGES=$folder/synth/stages \
    EQ_WORK=$folder/proof EQ_WALL=$budget sh tools/eq.sh > "$folder/proof.out" 2>&1
  proof_status=$?
  proof_seconds=$(( $(date +%s) - start ))
  if [ $proof_status -eq 0 ]; then
    result=proved
  else
    result=$(sed -n 's/^.*eqcheck ran [0-9]* s and ended with \([0-9]*\)$/exit \1/p' "$folder/proof.out")
    [ -n "$result" ] || result="not run"
    tail -n 3 "$folder/proof.out"
  fi
  printf '%-20s %-12s %8s %8d %8d  %s\n' "$unit" "$result" "$cells" "$synth_seconds" \
    "$proof_seconds" "$boxes" >> "$summary"
done

echo
cat "$summary"
[ -f "$summary.errors" ] && { cat "$summary.errors"; rm -f "$summary.errors"; status=1; }
proved=$(awk 'NR > 1 && $2 == "proved"' "$summary" | wc -l)
total=$(awk 'NR > 1' "$summary" | wc -l)
[ "$total" -gt 0 ] || status=1
[ "$proved" -eq "$total" ] || status=1
echo
if [ $status -ne 0 ]; then
  fail "$proved of $total units proved (logs in $work)"
fi
echo "equivalence $build: every unit proved, $proved of $total"
