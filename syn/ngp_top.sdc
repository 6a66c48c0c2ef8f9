# Nagpur-BF timing constraints, ASAP7 (ps, fF)

set core_period 2778
set link_period 2560

# Port budgets as shares of the period, and the hold time of the receiver
set input_max_share 0.30
set input_min_share 0.05
set output_max_share 0.30
set output_hold 20

# Clocks. A unit synthesized alone has the core clock only.
create_clock -name i_clk -period $core_period [get_ports i_clk]
set link_clocks {}
foreach clock {i_rx_clk i_tx_clk} {
  if {[llength [get_ports -quiet $clock]] > 0} {
    create_clock -name $clock -period $link_period [get_ports $clock]
    lappend link_clocks $clock
  }
}
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# The three clocks come from unrelated sources. Data crosses between them only
# through the ngp_cdc_fifo and ngp_sync wrappers, which carry the crossing
# themselves, so no path between the domains is timed.
if {[llength $link_clocks] > 0} {
  set groups [list -group [get_clocks i_clk]]
  foreach clock $link_clocks {
    lappend groups -group [get_clocks $clock]
  }
  set_clock_groups -asynchronous -name domains {*}$groups
}

# Ports by domain. Unit ports named for the link (such as status from the
# receiver) belong to the core where the unit has no link clock.
set clock_ports {i_clk i_rx_clk i_tx_clk}
set reset_ports {}
foreach domain {core rx tx} {
  set inputs($domain) {}
  set outputs($domain) {}
}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact $clock_ports $name] >= 0} {
    continue
  }
  if {[string match i_rx_* $name] && "i_rx_clk" in $link_clocks} {
    lappend inputs(rx) $port
  } elseif {[string match i_tx_* $name] && "i_tx_clk" in $link_clocks} {
    lappend inputs(tx) $port
  } else {
    lappend inputs(core) $port
  }
  if {[string match *rst_n $name]} {
    lappend reset_ports $port
  }
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[string match o_rx_* $name] && "i_rx_clk" in $link_clocks} {
    lappend outputs(rx) $port
  } elseif {[string match o_tx_* $name] && "i_tx_clk" in $link_clocks} {
    lappend outputs(tx) $port
  } else {
    lappend outputs(core) $port
  }
}

# Port delays
foreach {domain clock period} [list core i_clk $core_period rx i_rx_clk $link_period \
                                    tx i_tx_clk $link_period] {
  if {[llength $inputs($domain)] > 0} {
    set_input_delay -clock $clock -max [expr {$input_max_share * $period}] $inputs($domain)
    set_input_delay -clock $clock -min [expr {$input_min_share * $period}] $inputs($domain)
  }
  if {[llength $outputs($domain)] > 0} {
    set_output_delay -clock $clock -max [expr {$output_max_share * $period}] $outputs($domain)
    set_output_delay -clock $clock -min [expr {-$output_hold}] $outputs($domain)
  }
}

# Drive and load
set port_inputs [concat $inputs(core) $inputs(rx) $inputs(tx)]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $port_inputs
set_load 2.0 [all_outputs]

# The reset inputs reach every flop as single unbuffered nets until placement
# builds their trees, so before placement we time data pins only. Synthesis
# sets resets_untimed for this, and the layout leaves it unset.
if {[info exists resets_untimed] && $resets_untimed && [llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
