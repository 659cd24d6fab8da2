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

# Crossings go only through the synchronizer and async FIFO wrappers, so no
# path between the core clock and a port clock is timed.
if {[llength $cop_clocks]} {
  set groups [list -group core_clk]
  foreach clock $cop_clocks {
    lappend groups -group $clock
  }
  set_clock_groups -asynchronous {*}$groups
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
set_input_delay -max [expr {$input_max * $core_period}] -clock core_clk $core_inputs
set_input_delay -min [expr {$input_min * $core_period}] -clock core_clk $core_inputs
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
        set_input_delay -max [expr {$input_max * $cop_period}] -clock $clock $port
        set_input_delay -min [expr {$input_min * $cop_period}] -clock $clock $port
      } else {
        set_output_delay -max [expr {$output_max * $cop_period}] -clock $clock $port
        set_output_delay -min [expr {$output_min * $cop_period}] -clock $clock $port
      }
    }
  }
}

# Board resets are asynchronous and pass a reset synchronizer before any use.
set_false_path -from [get_ports -quiet {i_rst_n i_cop_rst_n*}]
