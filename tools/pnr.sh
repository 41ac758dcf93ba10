#!/bin/sh
# Runs the OpenROAD flow's Makefile with laypnr in place of openroad, from
# the synthesized netlist to the final layout, then the checks after layout.
# The settings come in the environment (tools/pnr.mk).

set -u
build=$PNR_BUILD
work=$PNR_WORK
netlist=$PNR_NETLIST
config=$PNR_CONFIG

fail() {
  echo "pnr $build: FAILED, $1"
  exit 1
}

# Inputs
command -v laypnr > /dev/null 2>&1 || fail "laypnr is not on PATH"
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not hold the OpenROAD flow"
[ -s "$netlist" ] || fail "$netlist is missing, run make synth BUILD=$build first"
[ -f "$config" ] || fail "$config is missing"

# The flow starts from the netlist. Its synthesis results are put in place,
# and make is told they are current, so that it does not run Yosys.
results=$work/results/asap7/ptr_$build/base
sdc=$PNR_ROOT/syn/ptr_top.sdc

# Because of that, make would go on from the stages of an older netlist,
# older constraints or older layout settings. A newer netlist, SDC, layout
# setting or hook clears this design's stages, and the layout starts again
# from the floorplan.
if [ -e "$results/1_2_yosys.v" ]; then
  settings=$(find "$config" "$PNR_ROOT/syn/layout" "$PNR_ROOT/tools/pnr_routed_repair.tcl" \
    -type f -newer "$results/1_2_yosys.v" | head -n 1)
  if [ "$results/1_2_yosys.v" -ot "$netlist" ] || [ ! -e "$results/1_2_yosys.sdc" ] \
    || [ "$results/1_2_yosys.sdc" -ot "$sdc" ] || [ -n "$settings" ]; then
    echo "pnr $build: the netlist, the constraints or the layout settings are newer than the layout's, so the layout starts again"
    for folder in results logs reports objects; do
      rm -rf "$work/$folder/asap7/ptr_$build"
    done
  fi
fi

mkdir -p "$results" "$work/logs" "$work/reports"
[ -e "$results/1_2_yosys.v" ] || cp "$netlist" "$results/1_2_yosys.v"
[ -e "$results/1_2_yosys.sdc" ] || cp "$sdc" "$results/1_2_yosys.sdc"
log=$work/flow.log
start=$(date +%s)
echo "pnr $build: running the flow on $PNR_CORES cores, log in $log"
make -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$config" WORK_HOME="$work" \
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$PNR_CORES" \
  PTR_ROOT="$PNR_ROOT" PTR_NETLIST="$netlist" PTR_BUILD="$build" \
  POST_DETAIL_ROUTE_TCL="$PNR_ROOT/tools/pnr_routed_repair.tcl" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  ${PNR_TARGET:-finish} > "$log" 2>&1
status=$?
end=$(date +%s)
echo "pnr $build: the flow ran $(( (end - start) / 60 )) min $(( (end - start) % 60 )) s" \
  | tee "$work/run_time.txt"
if [ $status -ne 0 ]; then
  tail -n 30 "$log"
  fail "the flow ended with status $status (log in $log)"
fi

# Checks after layout, on the flow's reports
$PNR_CHECK --reports "$work/reports/asap7/ptr_$build/base" \
  --logs "$work/logs/asap7/ptr_$build/base" --results "$results" \
  --run-time "$work/run_time.txt" || fail "the checks after layout failed"
echo "pnr $build: done, results in $results"
