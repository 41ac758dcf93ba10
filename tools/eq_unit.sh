#!/bin/sh
# One row of the unit-by-unit proof: synthesizes the unit alone with its
# stages and proves it within its budget. The arguments are the row (unit,
# budget, boxed units), the settings come in the environment, and the result
# goes to <unit>/result.txt in EQ_WORK.

set -u
unit=$1
budget=$2
shift 2
boxes="$*"
folder=$EQ_WORK/$unit
rm -rf "$folder"
mkdir -p "$folder"

row() {
  printf '%-20s %-12s %8s %8s %8s %8s %8s  %s\n' "$unit" "$1" "$2" "$3" "$4" "$5" "$6" "$boxes" \
    > "$folder/result.txt"
}

# Processor time and peak memory of eqcheck from its report. The budget is
# wall time, so a row that ends without an answer after little processor time
# was starved by the load on the machine rather than stuck.
report_figure() {
  sed -n "s/.*\"resources\":{[^}]*\"$1\":\([0-9]*\).*/\1/p" "$folder/proof/report.json" 2>/dev/null
}

case $budget in
  ''|*[!0-9]*)
    row "bad budget" - - - - -
    exit 1
    ;;
esac
if [ "$unit" = ptr_top ]; then
  sdc=$EQ_TOP_SDC
else
  sdc=$EQ_UNIT_SDC
fi

echo "equivalence $EQ_BUILD: $unit, synthesis"
start=$(date +%s)
SYN_TOP=$unit SYN_BOXES=$boxes SYN_OUT=$folder/synth SYN_SDC=$sdc sh tools/synth.sh \
  > "$folder/synth.out" 2>&1
synth_status=$?
synth_seconds=$(( $(date +%s) - start ))
cells=$(sed -n 's/^cells  *\([0-9]*\)$/\1/p' "$folder/synth/summary.txt" 2>/dev/null)
if [ $synth_status -ne 0 ] || [ -z "$cells" ]; then
  echo "equivalence $EQ_BUILD: $unit, synthesis FAILED (log in $folder/synth.out)"
  row "no netlist" - "$synth_seconds" - - -
  exit 1
fi

echo "equivalence $EQ_BUILD: $unit, $cells cells, proof within $budget s"
start=$(date +%s)
EQ_TOP=$unit EQ_BOXES=$boxes EQ_NETLIST=$folder/synth/$unit.v EQ_STAGES=$folder/synth/stages \
  EQ_WORK=$folder/proof EQ_WALL=$budget sh tools/eq.sh > "$folder/proof.out" 2>&1
proof_status=$?
proof_seconds=$(( $(date +%s) - start ))
cpu_seconds=$(report_figure cpu_s)
peak_mb=$(report_figure peak_rss_mb)
[ -n "$cpu_seconds" ] || cpu_seconds=-
[ -n "$peak_mb" ] || peak_mb=-
if [ $proof_status -eq 0 ]; then
  echo "equivalence $EQ_BUILD: $unit proved in $proof_seconds s ($cpu_seconds s of processor time)"
  row proved "$cells" "$synth_seconds" "$proof_seconds" "$cpu_seconds" "$peak_mb"
  exit 0
fi
result=$(sed -n 's/^.*eqcheck ran [0-9]* s and ended with \([0-9]*\)$/exit \1/p' "$folder/proof.out")
[ -n "$result" ] || result="not run"
echo "equivalence $EQ_BUILD: $unit FAILED, $result after $proof_seconds s" \
  "($cpu_seconds s of processor time, log in $folder/proof.out)"
row "$result" "$cells" "$synth_seconds" "$proof_seconds" "$cpu_seconds" "$peak_mb"
exit 1
