# The same file constrains pk_top and every unit laid out alone. Liberty time
# is in picoseconds.

# CLOCKS
set clk_period 1875
set axi_period 5000

create_clock -name clk -period $clk_period [get_ports clk]
set axi_clock_port [get_ports -quiet s_axil_aclk]
if {[llength $axi_clock_port] > 0} {
  create_clock -name s_axil_aclk -period $axi_period $axi_clock_port
}

# PORT GROUPS
# AXI4-Lite ports and the synchronized interrupt belong to s_axil_aclk, every
# other port to clk.
set clk_inputs {}
set axi_inputs {}
set clk_outputs {}
set axi_outputs {}
foreach port [all_inputs -no_clocks] {
  if {[string match "s_axil_*" [get_full_name $port]]} {
    lappend axi_inputs $port
  } else {
    lappend clk_inputs $port
  }
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {[string match "s_axil_*" $name] || $name eq "irq"} {
    lappend axi_outputs $port
  } else {
    lappend clk_outputs $port
  }
}
if {[llength $axi_clock_port] == 0 && ([llength $axi_inputs] + [llength $axi_outputs]) > 0} {
  error "AXI4-Lite ports without s_axil_aclk"
}

# PORT DELAYS
# Block ports get 600 ps (clk) and 1,500 ps (s_axil_aclk) of the period for
# the logic outside. A unit laid out alone meets flops of its neighbours,
# whose clock-to-output and wire across the block take about 500 ps, so its
# ports get that on both sides. The minimum delays model the fastest
# neighbour flop at the fast corner.
if {[current_design] eq "pk_top"} {
  set clk_port_max 600
  set clk_port_min 50
} else {
  set clk_port_max 500
  set clk_port_min 20
}
set axi_port_max 1500
set axi_port_min 100

# The ports of a unit meet flops of its neighbours on the same clock tree, so
# unit port delays start at the clock pin of one of its own flops and carry
# the insertion delay once the tree is built. Taken from the bare clock edge,
# the 20 ps minimum left every input of pk_rpt 170 to 300 ps short of hold
# after CTS. Before CTS the clocks are ideal and the pin adds nothing. Block
# ports meet the outside and stay on the clock edge.
proc port_reference {clock_name} {
  if {[current_design] eq "pk_top"} {
    return {}
  }
  foreach pin [all_registers -clock_pins -edge_triggered -clock [get_clocks $clock_name]] {
    if {![string match "fake*" [get_property [get_cells -of_objects $pin] ref_name]]} {
      return [list -reference_pin $pin]
    }
  }
  return {}
}

if {[llength $clk_inputs] + [llength $clk_outputs] > 0} {
  set reference [port_reference clk]
}
if {[llength $clk_inputs] > 0} {
  set_input_delay -max $clk_port_max -clock clk {*}$reference $clk_inputs
  set_input_delay -min $clk_port_min -clock clk {*}$reference $clk_inputs
}
if {[llength $clk_outputs] > 0} {
  set_output_delay -max $clk_port_max -clock clk {*}$reference $clk_outputs
  set_output_delay -min $clk_port_min -clock clk {*}$reference $clk_outputs
}
if {[llength $axi_inputs] + [llength $axi_outputs] > 0} {
  set reference [port_reference s_axil_aclk]
}
if {[llength $axi_inputs] > 0} {
  set_input_delay -max $axi_port_max -clock s_axil_aclk {*}$reference $axi_inputs
  set_input_delay -min $axi_port_min -clock s_axil_aclk {*}$reference $axi_inputs
}
if {[llength $axi_outputs] > 0} {
  set_output_delay -max $axi_port_max -clock s_axil_aclk {*}$reference $axi_outputs
  set_output_delay -min $axi_port_min -clock s_axil_aclk {*}$reference $axi_outputs
}

# CLOCK CROSSINGS
# The domains meet only at the first flop of each bit synchronizer and in the
# handshake payload (address, write data and write flag one way, response the
# other), which is held stable from before the request until the acknowledge.
# Every path between the clocks gets one clk period without clock latency (the
# OpenSTA form of -datapath_only), so the payload settles well before the
# synchronized request is seen. The clocks
# have no fixed phase, so hold checks between them are dropped. Synthesis
# names the payload flops after the module ports they drive, so the
# exceptions are set between the clocks rather than on named flops.
if {[llength $axi_clock_port] > 0} {
  set_max_delay -ignore_clock_latency $clk_period -from [get_clocks s_axil_aclk] -to [get_clocks clk]
  set_max_delay -ignore_clock_latency $clk_period -from [get_clocks clk] -to [get_clocks s_axil_aclk]
  set_false_path -hold -from [get_clocks s_axil_aclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks s_axil_aclk]
}
