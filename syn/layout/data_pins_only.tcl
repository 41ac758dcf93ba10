# Times data pins only. Recovery and removal checks at the asynchronous reset
# pins are left out until the reset nets have been buffered in placement,
# because an unbuffered reset net would send timing repair after it.
set ::sta_recovery_removal_checks_enabled 0
puts "timing data pins only, recovery and removal checks are off in this step"
