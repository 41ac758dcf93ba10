#!/bin/sh
# Proves the routed netlist of ptr_top equal to the netlist that layout read,
# with eqcheck. Layout buffers, resizes, builds the clock tree, ties
# constants and deletes registers that only feed themselves, so registers are
# matched by the checker rather than paired by name. Together with make
# equiv-netlist NETLIST=synth on the netlist that layout read, this ties the
# routed netlist to the RTL. Only exit 0 of eqcheck passes. The settings come
# in the environment (tools/eq.mk).

set -u
build=$EQ_BUILD
work=$EQ_WORK

fail() {
  echo "layout equivalence $build: FAILED, $1"
  exit 1
}
. "$(dirname "$0")/eq_run.sh"

command -v eqcheck > /dev/null 2>&1 || fail "eqcheck is not on PATH"
[ -s "$EQ_GOLDEN" ] || fail "$EQ_GOLDEN is missing, run make pnr first"
[ -s "$EQ_NETLIST" ] || fail "$EQ_NETLIST is missing, run make pnr first"
[ "$EQ_GOLDEN" -ot "$EQ_NETLIST" ] || fail "$EQ_NETLIST is older than $EQ_GOLDEN, run make pnr again"

# eqcheck refuses a path through a symbolic link and inputs in its working
# folder, so it runs in the real folder with the inputs one folder below
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$EQ_GOLDEN" "$work/in/layout_in.v"
cp "$EQ_NETLIST" "$work/in/routed.v"

# Every register and macro of the routed netlist must be one of the netlist
# that layout read. Those of the golden that layout deleted are listed.
instances() {
  grep -oE '^ *(DFF[A-Za-z0-9_]*|fakeram[A-Za-z0-9_]*) +[^ ]+' "$1" | awk '{print $2}' | LC_ALL=C sort
}
instances "$work/in/layout_in.v" > "$work/golden_state.txt"
instances "$work/in/routed.v" > "$work/routed_state.txt"
[ -s "$work/golden_state.txt" ] || fail "no register or macro found in $EQ_GOLDEN"
LC_ALL=C comm -13 "$work/golden_state.txt" "$work/routed_state.txt" > "$work/added.txt"
LC_ALL=C comm -23 "$work/golden_state.txt" "$work/routed_state.txt" > "$work/removed.txt"
[ -s "$work/added.txt" ] && fail "$(wc -l < "$work/added.txt") registers or macros of the routed netlist are not in the golden, see $work/added.txt"
echo "layout equivalence $build: $(wc -l < "$work/routed_state.txt") registers and macros in both netlists," \
  "$(wc -l < "$work/removed.txt") of the golden removed by layout (see $work/removed.txt)"

lib_list=$(eq_libs)
cat > "$work/job.yaml" <<JOB
input_paths: ['in/layout_in.v', 'in/routed.v']
verilog_design1_top: 'ptr_top'
verilog_design2_top: 'ptr_top'
liberty_files: [$lib_list]
mode: replace
clock: ['clk_i']
budget_wall_s: $EQ_WALL
budget_rss_gb: $EQ_RSS
threads: $EQ_THREADS
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

echo "layout equivalence $build: proving $EQ_NETLIST against $EQ_GOLDEN, at most $EQ_WALL s"
eq_run "layout equivalence $build" "$work" "the routed netlist differs from the netlist that layout read"
