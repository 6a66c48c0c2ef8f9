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

# Clock crossings
#
# The three clocks come from unrelated sources, and data crosses between them
# only through the ngp_sync and ngp_cdc_fifo wrappers. We find the first stage
# of every synchronizer and the flop storage of every crossing FIFO by their
# register names, so new instances of the wrappers are covered as they come.
# Each path into another clock through them is bounded, without clock latency,
# by the smaller of the two clocks' periods, and has no hold check. A gray bus
# changes at most once per period of the clock that writes it, so every bit
# must land within one such period to keep a sampled code at most one step
# from the pointer. The synchronizer stages absorb the rest. The clocks are
# not declared as asynchronous groups, because the timer drops delay limits
# between groups. Any other path between them is timed as between related
# clocks and shows as failing, which is how a crossing outside the wrappers
# is caught.
#
# A FIFO whose storage is a register file macro crosses inside the macro,
# between its write and read clock pins. No timing arc joins the two, so
# there is nothing to bound, and its pointers carry the crossing.
proc crossing_cells {pattern expression} {
  set cells {}
  foreach cell [get_cells -hierarchical -quiet $pattern] {
    if {[regexp $expression [get_full_name $cell]]} {
      lappend cells $cell
    }
  }
  return $cells
}

set clock_periods [list i_clk $core_period]
foreach clock $link_clocks {
  lappend clock_periods $clock $link_period
}

if {[llength $link_clocks] > 0} {
  # Synchronizer first stages, and the FIFOs known by their pointer synchronizer
  set sync_cells [crossing_cells *sync_r* {(^|[./])sync_r\\?\[0\\?\]}]
  set fifo_prefixes {}
  foreach cell $sync_cells {
    set name [get_full_name $cell]
    set at [string first u_rd_wr_gray_sync $name]
    if {$at >= 0} {
      lappend fifo_prefixes [string range $name 0 [expr {$at - 1}]]
    }
  }
  set storage_cells {}
  foreach cell [crossing_cells *mem_r* {g_flops[.]mem_r}] {
    set name [get_full_name $cell]
    foreach prefix $fifo_prefixes {
      if {[string first $prefix $name] == 0} {
        lappend storage_cells $cell
        break
      }
    }
  }

  # Each by the clock of its domain, the core taking what no link clock has
  foreach {clock period} $clock_periods {
    set sync($clock) {}
    set storage($clock) {}
  }
  set link_registers [dict create]
  foreach clock $link_clocks {
    foreach cell [all_registers -clock [get_clocks $clock] -cells] {
      dict set link_registers [get_full_name $cell] $clock
    }
  }
  foreach kind {sync storage} cells [list $sync_cells $storage_cells] {
    foreach cell $cells {
      set clock i_clk
      if {[dict exists $link_registers [get_full_name $cell]]} {
        set clock [dict get $link_registers [get_full_name $cell]]
      }
      lappend ${kind}($clock) $cell
    }
  }

  foreach {to to_period} $clock_periods {
    foreach {from from_period} $clock_periods {
      if {$from eq $to} {
        continue
      }
      set period [expr {min($from_period, $to_period)}]
      if {[llength $sync($to)] > 0} {
        set_max_delay $period -ignore_clock_latency -from [get_clocks $from] -to $sync($to)
        set_false_path -hold -from [get_clocks $from] -to $sync($to)
      }
      if {[llength $storage($from)] > 0} {
        set_max_delay $period -ignore_clock_latency -from $storage($from) -to [get_clocks $to]
        set_false_path -hold -from $storage($from) -to [get_clocks $to]
      }
      puts "crossing from $from into $to within $period ps:\
        [llength $sync($to)] synchronizer inputs of $to, [llength $storage($from)] FIFO storage bits of $from"
    }
  }
}

# Ports by domain. Unit ports named for the link (such as status from the
# receiver) belong to the core where the unit has no link clock. The
# transmitter's drop pulse is named for the link but comes from a core
# register, so it stays with the core.
set clock_ports {i_clk i_rx_clk i_tx_clk}
set core_named_ports {o_tx_drop}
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
  if {$name in $core_named_ports} {
    lappend outputs(core) $port
  } elseif {[string match o_rx_* $name] && "i_rx_clk" in $link_clocks} {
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
