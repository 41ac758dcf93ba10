# Headroom selection against serial evaluation, bounded model check from
# reset. The loop arithmetic is narrowed to 8 bits and every notional and
# base to 1 bit, with credits of -1 to 1, which cannot wrap within the depth.
# Four lanes at depth 4 judge two beats, the second chained on the first;
# two lanes at depth 6 judge four, so the chain through the beat two ahead
# is covered too.
[tasks]
four
two

[options]
mode bmc
four: depth 4
two: depth 6
multiclock off
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D NARROW -D NARROW_WIDTH=1 -D PTR_LOOP_WIDTH=8 --top ptr_acct_loop_fv ptr_cfg_pkg.sv ptr_pkg.sv ptr_slot_pkg.sv ptr_acct_loop.sv ptr_acct_loop_chk.sv ptr_acct_loop_fv.sv
prep -top ptr_acct_loop_fv

[files]
four: cfg/ptr_cfg_pkg.sv
two: cfg_two/ptr_cfg_pkg.sv
../rtl/ptr_pkg.sv
../rtl/ptr_slot_pkg.sv
../rtl/ptr_acct_loop.sv
../rtl/chk/ptr_acct_loop_chk.sv
ptr_acct_loop_fv.sv
