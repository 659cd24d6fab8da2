# Pumlumon-DCLS timing constraints

# Times are in picoseconds, as in the ASAP7 libraries.
set core_period 2500
set cop_period 4000

# Port budgets as shares of the period
set input_max 0.20
set input_min 0.02
set output_max 0.20
set output_min 0.02

# Core clock
create_clock -name core_clk -period $core_period [get_ports i_clk]

# Create one clock for each coprocessor port
set cop_clocks {}
foreach port [get_ports -quiet i_cop_clk*] {
  set index 0
  regexp {\[([0-9]+)\]$} [get_full_name $port] -> index
  create_clock -name cop_clk$index -period $cop_period $port
  lappend cop_clocks cop_clk$index
}

# Clock tree insertion delay of the launching flops
# The cores that drive the inputs are clocked from the same trees, so each
# input delay adds the insertion delay of the routed tree. The minimum takes
# its earliest fast-corner (BC) arrival and the maximum its latest slow-corner
# (WC) arrival, so that neither check is optimistic at either corner or in
# synthesis. The tree moves by some 30 ps from one layout to the next, so the
# figures span every routed layout measured, widened by 30 ps and rounded
# outward to 10 ps. make pnr fails a layout whose tree lies outside them. The
# Large build is the one with two port clocks, and these share one pair of
# figures because either tree can come out the slower.
if {[llength $cop_clocks] > 1} {
  set latency_min [dict create core_clk 160 cop_clk0 50 cop_clk1 50]
  set latency_max [dict create core_clk 470 cop_clk0 290 cop_clk1 290]
} else {
  set latency_min [dict create core_clk 110 cop_clk0 40]
  set latency_max [dict create core_clk 330 cop_clk0 180]
}

# Split the ports by clock domain
set core_inputs {}
set core_outputs {}
set cop_ports {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {[string match i_clk $name] || [string match i_cop_clk* $name]} continue
  if {[string match i_cop_* $name] || [string match o_cop_* $name]} {
    lappend cop_ports $port
  } elseif {[get_property $port direction] eq "input"} {
    lappend core_inputs $port
  } else {
    lappend core_outputs $port
  }
}

# Delay the core ports
set_input_delay -max [expr {$input_max * $core_period + [dict get $latency_max core_clk]}] \
    -clock core_clk $core_inputs
set_input_delay -min [expr {$input_min * $core_period + [dict get $latency_min core_clk]}] \
    -clock core_clk $core_inputs
set_output_delay -max [expr {$output_max * $core_period}] -clock core_clk $core_outputs
set_output_delay -min [expr {$output_min * $core_period}] -clock core_clk $core_outputs

# Delay each port-side bit on the clock of its own port
# A bus of the port side packs one field a port, lowest port first.
if {[llength $cop_clocks]} {
  set buses [dict create]
  foreach port $cop_ports {
    set name [get_full_name $port]
    set bus $name
    set index 0
    regexp {^(.*)\[([0-9]+)\]$} $name -> bus index
    dict lappend buses $bus [list $port $index]
  }
  dict for {bus bits} $buses {
    set field [expr {max(1, [llength $bits] / [llength $cop_clocks])}]
    foreach bit $bits {
      lassign $bit port index
      set clock cop_clk[expr {$index / $field}]
      if {[get_property $port direction] eq "input"} {
        set_input_delay -max [expr {$input_max * $cop_period + [dict get $latency_max $clock]}] \
            -clock $clock $port
        set_input_delay -min [expr {$input_min * $cop_period + [dict get $latency_min $clock]}] \
            -clock $clock $port
      } else {
        set_output_delay -max [expr {$output_max * $cop_period}] -clock $clock $port
        set_output_delay -min [expr {$output_min * $cop_period}] -clock $clock $port
      }
    }
  }
}

# Delay the resets on the clock of their own domain
set_input_delay -max [expr {$input_max * $core_period + [dict get $latency_max core_clk]}] \
    -clock core_clk [get_ports i_rst_n]
set_input_delay -min [expr {$input_min * $core_period + [dict get $latency_min core_clk]}] \
    -clock core_clk [get_ports i_rst_n]
foreach port [get_ports -quiet i_cop_rst_n*] {
  set index 0
  regexp {\[([0-9]+)\]$} [get_full_name $port] -> index
  set_input_delay -max [expr {$input_max * $cop_period + [dict get $latency_max cop_clk$index]}] \
      -clock cop_clk$index $port
  set_input_delay -min [expr {$input_min * $cop_period + [dict get $latency_min cop_clk$index]}] \
      -clock cop_clk$index $port
}

# Board resets are asynchronous and are sampled by every stage of their one
# reset synchronizer, so that reset asserts at the first edge that samples the
# pin low. Only the first stage decides the release, because every later stage
# takes its predecessor too. These paths are not timed.
set_false_path -from [get_ports -quiet {i_rst_n i_cop_rst_n*}] \
    -to [get_cells -quiet *reset_sync.stage_r*]

# Time the crossings between the core clock and each port clock
# Every path between two clocks must end in the first stage of a synchronizer
# (pml_sync) or start at the storage of an asynchronous FIFO
# (pml_async_fifo). Gray pointers and single-bit levels enter a synchronizer
# and are bounded by the shorter period, so that the pointer bits keep their
# order. A FIFO word is read at least two reader cycles after its write, so
# its path is bounded by the reader's period as if it were the reader's own
# register. Both bounds leave out clock latency, and neither has a hold check.
# Any other path between the clocks stays timed and shows up as a failure.
set sync_bound [expr {min($core_period, $cop_period)}]

proc cells_named {cells} {
  set names {}
  foreach cell $cells {
    dict set names [get_full_name $cell] 1
  }
  return $names
}

proc cells_of_clock {clock names} {
  set found {}
  foreach cell [all_registers -cells -clock [get_clocks $clock]] {
    if {[dict exists $names [get_full_name $cell]]} {
      lappend found $cell
    }
  }
  return $found
}

set sync_names [cells_named [get_cells -quiet *.meta_r*]]

# Find the storage of each FIFO by the pointer synchronizer beside it
set fifo_prefixes {}
foreach name [dict keys $sync_names] {
  set at [string first ".u_wr_to_rd.meta_r" $name]
  if {$at > 0} {
    dict set fifo_prefixes [string range $name 0 [expr {$at - 1}]] 1
  }
}
set fifo_names {}
foreach cell [get_cells -quiet *.u_ram.mem_r*] {
  set name [get_full_name $cell]
  set at [string first ".u_ram.mem_r" $name]
  if {[dict exists $fifo_prefixes [string range $name 0 [expr {$at - 1}]]]} {
    dict set fifo_names $name 1
  }
}
set clocks [concat core_clk $cop_clocks]
foreach launch $clocks {
  foreach capture $clocks {
    if {$launch eq $capture} continue
    set read_bound [expr {$capture eq "core_clk" ? $core_period : $cop_period}]
    set capture_syncs [cells_of_clock $capture $sync_names]
    set launch_words [cells_of_clock $launch $fifo_names]
    if {[llength $capture_syncs]} {
      set_max_delay $sync_bound -ignore_clock_latency -from [get_clocks $launch] -to $capture_syncs
      set_false_path -hold -from [get_clocks $launch] -to $capture_syncs
    }
    if {[llength $launch_words]} {
      set_max_delay $read_bound -ignore_clock_latency -from $launch_words -to [get_clocks $capture]
      set_false_path -hold -from $launch_words -to [get_clocks $capture]
    }
  }
}
