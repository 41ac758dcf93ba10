#!/bin/sh
# Proves a netlist of ptr_top, or of one unit (EQ_TOP), equal to the RTL with
# eqcheck. The reference is written by gatesyn ref with the SRAM macros and
# the units of EQ_BOXES as black boxes, so these are compared at their pins.
# Only exit 0 of eqcheck passes. The settings come in the environment
# (tools/eq.mk, tools/eq_units.sh).

set -u
build=$EQ_BUILD
work=$EQ_WORK
top=${EQ_TOP:-ptr_top}
unit_boxes=${EQ_BOXES:-}

fail() {
  echo "equivalence $build: FAILED, $1"
  exit 1
}
. "$(dirname "$0")/eq_run.sh"

command -v eqcheck > /dev/null 2>&1 || fail "eqcheck is not on PATH"
command -v gatesyn > /dev/null 2>&1 || fail "gatesyn is not on PATH"
[ -s "$EQ_NETLIST" ] || fail "$EQ_NETLIST is missing"
[ -d "$EQ_STAGES" ] || fail "$EQ_STAGES is missing, synthesize again to write the stages"

# eqcheck refuses a path through a symbolic link and inputs in its working
# folder, so it runs in the real folder with the inputs one folder below
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$EQ_NETLIST" "$work/in/net.v"
cp -r "$EQ_STAGES" "$work/in/stages"

sources=$(sed -e 's/#.*//' -e 's#//.*##' "$EQ_LISTS")
boxes=""
for macro in $EQ_MACROS $unit_boxes; do
  boxes="$boxes --blackbox $macro"
done
libs=""
for lib in $EQ_LIBS; do
  libs="$libs --lib $lib"
done
echo "equivalence $build: writing the reference"
gatesyn ref --top "$top" $libs $boxes --findings "$work/in/findings.txt" \
  -o "$work/in/ref.v" $sources > "$work/ref.log" 2>&1 \
  || { tail -n 20 "$work/ref.log"; fail "gatesyn ref ended with an error (log in $work/ref.log)"; }

# Macros that synthesis removed, because nothing reads their data, have no
# partner in the netlist, and eqcheck gives no answer then. They are taken
# out of the reference, their read data is driven with x, and they are listed
# in removed_boxes.txt. The check takes that x as any value.
box_pattern="fakeram[^[:space:]]*"
for unit in $unit_boxes; do
  box_pattern="$box_pattern|$unit"
done
box_names() {
  grep -E "^[[:space:]]*($box_pattern) [^[:space:]]+ +\\(\$" "$1" | awk '{print $1 " " $2}' | sort
}
# A unit box is written with the parameters its instance sets, which eqcheck
# refuses. The boxes are compared at their pins and the unit's own row proves
# its inside, so the parameters are taken off the netlist's box instances.
sed -E -i "s/^([[:space:]]*($box_pattern)) #\(.*\) ([^[:space:]]+ +\()\$/\1 \3/" "$work/in/net.v"
box_names "$work/in/ref.v" > "$work/ref_boxes.txt"
box_names "$work/in/net.v" > "$work/net_boxes.txt"
comm -23 "$work/ref_boxes.txt" "$work/net_boxes.txt" > "$work/removed_boxes.txt"
comm -13 "$work/ref_boxes.txt" "$work/net_boxes.txt" > "$work/extra_boxes.txt"
[ -s "$work/extra_boxes.txt" ] && fail "the netlist has boxes that the reference lacks, see $work/extra_boxes.txt"
if [ "$top" = ptr_top ] && [ -z "$unit_boxes" ] && [ -n "$EQ_MACROS" ]; then
  [ -s "$work/ref_boxes.txt" ] || fail "no macro found in the reference"
fi
# Only a macro's read data can be driven with x. A unit box that synthesis
# removed fails the step.
grep -v '^fakeram' "$work/removed_boxes.txt" > "$work/removed_units.txt"
[ -s "$work/removed_units.txt" ] && fail "synthesis removed units that the reference keeps, see $work/removed_units.txt"
if [ -s "$work/removed_boxes.txt" ]; then
  echo "equivalence $build: $(wc -l < "$work/removed_boxes.txt") macros that synthesis removed are taken out of the reference:"
  sed 's/^/  /' "$work/removed_boxes.txt"
  awk -v list="$work/removed_boxes.txt" '
    BEGIN { while ((getline line < list) > 0) { split(line, words, " "); removed[words[2]] = 1 } }
    skip && /^[[:space:]]*\.rd_out\(/ {
      data = $0
      sub(/^[[:space:]]*\.rd_out\(/, "", data)
      sub(/\),?[[:space:]]*$/, "", data)
      printf "  assign %s = {%d{1'"'"'bx}};\n", data, width
    }
    skip { if ($0 ~ /\);[[:space:]]*$/) skip = 0; next }
    $1 ~ /^fakeram/ && ($2 in removed) {
      width = $1
      sub(/^.*x/, "", width)
      skip = 1
      next
    }
    { print }
  ' "$work/in/ref.v" > "$work/in/ref_kept.v" && mv "$work/in/ref_kept.v" "$work/in/ref.v"
fi

# The findings name x, undriven values and the like that the check must know
if grep -qE '^(x|z|undriven|full_case|parallel_case) ' "$work/in/findings.txt"; then
  care=dont_care
else
  care=free
fi

# A reset named in EQ_RESET (name=value) is held for EQ_RESET_CYCLES ticks
# before the designs are compared
reset_lines=""
if [ -n "${EQ_RESET:-}" ]; then
  reset_lines="reset: {$(echo "$EQ_RESET" | sed 's/=/: /')}
reset_cycles: ${EQ_RESET_CYCLES:-4}
"
fi

lib_list=$(eq_libs)
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $care
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: $EQ_WALL
${reset_lines}budget_rss_gb: $EQ_RSS
threads: $EQ_THREADS
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

echo "equivalence $build: proving $EQ_NETLIST, at most $EQ_WALL s"
eq_run "equivalence $build" "$work" "the netlist differs from the RTL"
