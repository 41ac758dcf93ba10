# Headroom selection against serial evaluation, bounded model check from
# reset. The loop arithmetic is narrowed, and notionals, bases and credits
# are kept small enough that nothing wraps within the depth. Tasks four and
# two take them from 0 to 1 (credits -1 to 1) in an 8-bit loop. Four lanes at
# depth 4 judge two beats, the second chained on the first; two lanes at
# depth 6 judge four, so the chain through the beat two ahead is covered too.
# Task wide takes them from 0 to 7 (credits -7 to 7) in a 10-bit loop, with
# two lanes at depth 4.
[tasks]
four
two
wide

[options]
mode bmc
four: depth 4
two: depth 6
wide: depth 4
multiclock off
timeout 900

[engines]
smtbmc bitwuzla

[script]
four: read_slang -D FORMAL -D NARROW -D NARROW_WIDTH=1 -D PTR_LOOP_WIDTH=8 --top ptr_acct_loop_fv ptr_cfg_pkg.sv ptr_pkg.sv ptr_slot_pkg.sv ptr_csa.sv ptr_acct_loop.sv ptr_acct_loop_chk.sv ptr_acct_loop_fv.sv
two: read_slang -D FORMAL -D NARROW -D NARROW_WIDTH=1 -D PTR_LOOP_WIDTH=8 --top ptr_acct_loop_fv ptr_cfg_pkg.sv ptr_pkg.sv ptr_slot_pkg.sv ptr_csa.sv ptr_acct_loop.sv ptr_acct_loop_chk.sv ptr_acct_loop_fv.sv
wide: read_slang -D FORMAL -D NARROW -D NARROW_WIDTH=3 -D PTR_LOOP_WIDTH=10 --top ptr_acct_loop_fv ptr_cfg_pkg.sv ptr_pkg.sv ptr_slot_pkg.sv ptr_csa.sv ptr_acct_loop.sv ptr_acct_loop_chk.sv ptr_acct_loop_fv.sv
prep -top ptr_acct_loop_fv

[files]
four: cfg/ptr_cfg_pkg.sv
two: cfg_two/ptr_cfg_pkg.sv
wide: cfg_two/ptr_cfg_pkg.sv
../rtl/ptr_pkg.sv
../rtl/ptr_slot_pkg.sv
../rtl/lib/ptr_csa.sv
../rtl/ptr_acct_loop.sv
../rtl/chk/ptr_acct_loop_chk.sv
ptr_acct_loop_fv.sv
