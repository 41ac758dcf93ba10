# Shared by tools/eq.sh and tools/eq_layout.sh, which source it after they
# define fail(). eq_libs prints the liberty list of a job file, and eq_run
# runs eqcheck on job.yaml in the working folder and fails unless it ends
# with exit 0.

eq_libs() {
  lib_list=""
  for lib in $EQ_LIBS; do
    lib_list="$lib_list${lib_list:+, }'$lib'"
  done
  echo "$lib_list"
}

# eq_run PREFIX WORK DIFFERENCE: PREFIX starts each line, DIFFERENCE says
# what exit 1 means
eq_run() {
  start=$(date +%s)
  (cd "$2" && eqcheck --config job.yaml) > "$2/eqcheck.out" 2>&1
  status=$?
  end=$(date +%s)
  tail -n 15 "$2/eqcheck.out"
  echo "$1: eqcheck ran $((end - start)) s and ended with $status"
  case $status in
    0) echo "$1: equivalent" ;;
    1) fail "$3 (report in $2)" ;;
    2) fail "no answer within the budget, which does not count as a pass (report in $2)" ;;
    *) fail "eqcheck refused the job or could not run (status $status, log in $2)" ;;
  esac
}
