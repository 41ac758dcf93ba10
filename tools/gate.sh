#!/bin/sh
# Runs the synthesized or routed netlist of ptr_top in poppy: the reset check
# of syn/gate and the named top-level tests of dv/, all from unknown values
# (no two-state start) with the kit's cell models, paths and timing checks
# off. The settings come in the environment (tools/gate.mk).

set -u
build=$GATE_BUILD
work=$GATE_WORK

fail() {
  echo "gate $build: FAILED, $1"
  exit 1
}

command -v poppy > /dev/null 2>&1 || fail "poppy is not on PATH"
[ -s "$GATE_NETLIST" ] || fail "$GATE_NETLIST is missing"
for model in $GATE_CELLS; do
  [ -f "$model" ] || fail "cell model $model is missing"
done
mkdir -p "$work"

# The netlist, its cells and macros, and the packages the benches import
cat > "$work/netlist.f" <<LIST
rtl/ptr_pkg.sv
rtl/cfg/$build/ptr_cfg_pkg.sv
$(for model in $GATE_CELLS $GATE_MACROS; do echo "$model"; done)
$GATE_NETLIST
LIST

status=0
run() {
  name=$1
  shift
  log=$work/$name.log
  start=$(date +%s)
  poppy sim --timescale 1ns/1ps -nospecify -f "$work/netlist.f" "$@" --seed "$GATE_SEED" \
    > "$log" 2>&1
  result=$?
  seconds=$(( $(date +%s) - start ))
  if [ $result -eq 0 ] && grep -q "TEST PASSED" "$log"; then
    echo "PASS  $name [$seconds s]"
  else
    echo "FAIL  $name [$seconds s] (log in $log)"
    grep -m 5 -E "Error|error|FATAL|Fatal|fatal" "$log"
    status=1
  fi
}

run reset syn/gate/ptr_gate_reset_tb.sv --top ptr_gate_reset_tb
for test in $GATE_TESTS; do
  run "$test" -f dv/ptr_tb.f --top ptr_tb +define+PTR_TB_NETLIST "+TEST=$test"
done

[ $status -eq 0 ] || fail "see the logs in $work"
echo "gate $build: passed"
