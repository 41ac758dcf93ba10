#!/bin/sh
# Runs tools/synth.tcl for one build and fails unless it ran whole with every
# constraint applied. The settings come in the environment (tools/synth.mk).

set -u
build=$SYN_BUILD
out=$SYN_OUT
top=$SYN_TOP
log=$out/synth.log
record=$out/synth.run.json

fail() {
  echo "synth $build: FAILED, $1"
  exit 1
}

# Inputs
command -v gatesyn > /dev/null 2>&1 || fail "gatesyn is not on PATH"
for file in $SYN_CELL_LIBS $SYN_LEFS $SYN_WIRE_RC $SYN_SDC $SYN_LISTS; do
  [ -f "$file" ] || fail "$file is missing"
done
for macro in $SYN_MACROS; do
  found=no
  for lib in $SYN_MACRO_LIBS; do
    if [ "$(basename "$lib" .lib)" = "$macro" ] && [ -f "$lib" ]; then
      found=yes
    fi
  done
  [ $found = yes ] || fail "macro $macro has no Liberty model"
done

# Memory. The whole large build peaks near 22 GiB, so it needs the machine
# to itself. We refuse to start without the memory it needs, and stop the
# run ourselves when the machine is about to run out, so that it ends with a
# plain message rather than a machine that thrashes.
available_kib() {
  sed -n 's/^MemAvailable: *\([0-9]*\) kB/\1/p' /proc/meminfo
}
need_gib=${SYN_MEMORY_GIB:-0}
have_gib=$(( $(available_kib) / 1048576 ))
if [ "$have_gib" -lt "$need_gib" ]; then
  fail "it needs about $need_gib GiB of free memory and $have_gib GiB are available; run it with nothing else on the machine"
fi

# Run
rm -rf "$out"
mkdir -p "$out"
echo "synth $build: running, log in $log"
gatesyn --run-record "$record" tools/synth.tcl > "$log" 2>&1 &
pid=$!
short=no
while kill -0 $pid 2> /dev/null; do
  if [ "$(available_kib)" -lt 262144 ]; then
    short=yes
    kill -9 $pid 2> /dev/null
    break
  fi
  sleep 2
done
wait $pid
status=$?
if [ $short = yes ]; then
  fail "stopped with less than 256 MiB of memory left; run it with nothing else on the machine"
fi
if [ $status -eq 137 ]; then
  fail "gatesyn was killed (status 137), most likely by the kernel for want of memory; run it with nothing else on the machine"
fi
if [ $status -ne 0 ]; then
  grep -E '^(ERROR|Warning)' "$log" | head -n 40
  fail "gatesyn ended with status $status (log in $log, record in $record)"
fi

# A refused or empty SDC line, flops that no clock reaches or ports without
# a delay leave paths untimed, so the run does not count.
refused=$(grep -E '\[(SDC-001|SDC-002|SDC-003|SDC-006)\]' "$log")
if [ -n "$refused" ]; then
  echo "$refused"
  fail "constraints were not applied (log in $log)"
fi

for product in $top.v summary.txt results.rpt timing.rpt endpoints.rpt cells.rpt \
  area.rpt macros.rpt; do
  [ -s "$out/$product" ] || fail "$out/$product was not written"
done

warnings=$(grep -c '^Warning' "$log")
if [ "$warnings" -ne 0 ]; then
  echo "synth $build: $warnings warnings in the log"
  grep '^Warning' "$log"
fi
echo
cat "$out/summary.txt"

# Under a clock that is out of reach the whole build aims at a longer period,
# so the worst path must be mended before the rest of the summary means much.
echo
grep -E '\[FLOW-040\]' "$log"
out_of_reach=$(grep -E '\[FLOW-042\]' "$log")
if [ -n "$out_of_reach" ]; then
  echo "$out_of_reach"
  echo "synth $build: the clock is missed by over 15%, so synthesis aimed at a longer period"
fi
echo
echo "synth $build: done, results in $out"
