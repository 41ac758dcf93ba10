#!/bin/sh
# Proves a build unit by unit. Each row of the unit list is synthesized alone
# by tools/synth.sh, with its stages, and proved against the RTL by
# tools/eq.sh within the row's own budget (tools/eq_unit.sh), EQ_JOBS rows at
# a time. The units a row names after its budget stay black boxes in both
# designs, so that row proves only the logic around them. The step fails
# unless every row proves. The settings come in the environment
# (tools/eq.mk).

set -u
build=$EQ_BUILD
list=$EQ_UNIT_LIST

fail() {
  echo "equivalence $build: FAILED, $1"
  exit 1
}

[ -f "$list" ] || fail "$list is missing"
mkdir -p "$EQ_WORK"
EQ_WORK=$(cd "$EQ_WORK" && pwd -P)
export EQ_WORK
summary=$EQ_WORK/summary.txt
rows=$(sed -e 's/#.*//' "$list" | awk 'NF')
[ -n "$rows" ] || fail "$list names no unit"
if [ -n "${EQ_ONLY:-}" ]; then
  rows=$(echo "$rows" | awk -v only=" $EQ_ONLY " 'index(only, " " $1 " ")')
  [ -n "$rows" ] || fail "no row of $list is named in EQ_ONLY ($EQ_ONLY)"
fi

start=$(date +%s)
echo "$rows" | xargs -P "${EQ_JOBS:-1}" -L 1 sh tools/eq_unit.sh
seconds=$(( $(date +%s) - start ))

printf '%-20s %-12s %8s %8s %8s %8s %8s  %s\n' unit result cells "synth s" "proof s" "cpu s" \
  "peak MB" boxes > "$summary"
total=0
proved=0
for unit in $(echo "$rows" | awk '{print $1}'); do
  total=$((total + 1))
  if [ -s "$EQ_WORK/$unit/result.txt" ]; then
    cat "$EQ_WORK/$unit/result.txt" >> "$summary"
    awk '$2 == "proved" {found = 1} END {exit !found}' "$EQ_WORK/$unit/result.txt" \
      && proved=$((proved + 1))
  else
    printf '%-20s %-12s\n' "$unit" "no result" >> "$summary"
  fi
done

echo
cat "$summary"
echo
echo "equivalence $build: $seconds s in all"
[ "$proved" -eq "$total" ] || fail "$proved of $total units proved (logs in $EQ_WORK)"
echo "equivalence $build: every unit proved, $proved of $total"
