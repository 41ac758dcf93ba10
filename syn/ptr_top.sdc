# Barometer-PTR timing constraints, for synthesis and layout. Times are in ps,
# the unit of the ASAP7 standard-cell libraries.

set clock_period 3125
set input_delay_max 1000
set input_delay_min 50
set output_delay_max 1000

# The receiving block needs its data held 50 ps past the edge, as our inputs
# assume of the sending one. The minimum output delay is minus that hold, and
# a positive value would let an output change before the edge.
set output_delay_min -50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# The blocks on either side of the ports run on the same clock tree, so the
# port delays count from the clock at their registers. Counted from the clock
# port, every input missed hold by the insertion delay (about 300 ps), and hold
# repair padded every input path to the limit of its buffer count.
#
# Layout sets PTR_PORT_REFERENCE, and each interface counts from the clock pin
# of one of its own port registers, which placement puts beside its ports. So
# each corner times the ports against its own tree. A virtual clock that
# followed the tree took one latency for both corners, and the small build
# then missed hold at the ports by 118.4 ps (slow) and 151.1 ps (fast).
# Synthesis builds no tree, and counts delays on a virtual clock from the edge
# at the registers.
if {[info exists ::env(PTR_PORT_REFERENCE)]} {
  set interfaces {
    {ing_* tod_ns_i rst_ni kill_i} u_ing.ready_q
    egr_*                          u_dec.out_last_q
    rpt_*                          u_xrp.ready_q
    ntc_*                          u_dec.u_ntc.valid_q
    csr_*                          u_csr.u_axi.awready_q
    aud_*                          u_aud.data_valid_q
    md_*                           u_mdp.md_tready_q
  }

  # A port that no pattern names would go untimed, so we count them
  set timed_ports 0
  foreach {patterns register} $interfaces {
    set reference [get_pins $register*/CLK]
    if {[llength $reference] != 1} {
      error "port register $register has [llength $reference] clock pins in the netlist"
    }
    set inputs [get_ports -filter "direction == input" $patterns]
    set outputs [get_ports -filter "direction == output" $patterns]
    incr timed_ports [expr {[llength $inputs] + [llength $outputs]}]

    if {[llength $inputs] > 0} {
      set_input_delay -clock clk -reference_pin $reference -max $input_delay_max $inputs
      set_input_delay -clock clk -reference_pin $reference -min $input_delay_min $inputs
    }
    if {[llength $outputs] > 0} {
      set_output_delay -clock clk -reference_pin $reference -max $output_delay_max $outputs
      set_output_delay -clock clk -reference_pin $reference -min $output_delay_min $outputs
    }
  }

  set port_count [expr {[llength [all_inputs -no_clocks]] + [llength [all_outputs]]}]
  if {$timed_ports != $port_count} {
    error "the port interfaces cover $timed_ports of $port_count ports"
  }
} else {
  create_clock -name clk_ports -period $clock_period
  set_clock_uncertainty 50 [get_clocks clk_ports]

  set inputs [all_inputs -no_clocks]
  set_input_delay -clock clk_ports -max $input_delay_max $inputs
  set_input_delay -clock clk_ports -min $input_delay_min $inputs
  set_output_delay -clock clk_ports -max $output_delay_max [all_outputs]
  set_output_delay -clock clk_ports -min $output_delay_min [all_outputs]
}

# The reset and the kill pin have no timing relation to clk_i. Each enters
# through its own two-flop synchronizer (the reset only at the asynchronous
# reset pins of the reset synchronizer), so both are cut from timing.
set_false_path -from [get_ports {rst_ni kill_i}]
