# Timing constraints of every unit laid out on its own (ASAP7 time unit: ps)

# 450 MHz, rounded down to whole picoseconds as in the top-level constraints
set clock_period 2220

create_clock -name clk -period $clock_period [get_ports clk_i]

# Ports are timed against a virtual copy of the clock. The layout gives it the insertion delay of
# the unit's own tree, because the neighbours' flip-flops hang on the same tree at the top level.
# Against the ideal clock a unit with a deep tree (several hundred ps) would pad every input for
# hold that is not needed there.
create_clock -name clk_ports -period $clock_period

# By default a port gives the far side 30 % of the cycle (666 ps) for its clock-to-q, logic and
# wire before an input arrives, and likewise for its logic and setup after an output leaves. That
# holds for ports that sit close to a register on at least one side.
set port_delay_max [expr {$clock_period * 0.30}]

# For hold we assume the quickest far side: a flip-flop with a buffer and a short wire, about
# 110 ps at the fast corner. An input then changes no earlier than 110 ps after the edge, and an
# output still has 110 ps of the far side's path in front of the far flip-flop.
set port_delay_min [expr {$clock_period * 0.05}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay -max $port_delay_max -clock clk_ports $data_inputs
set_input_delay -min $port_delay_min -clock clk_ports $data_inputs
set_output_delay -max $port_delay_max -clock clk_ports [all_outputs]
set_output_delay -min $port_delay_min -clock clk_ports [all_outputs]

# Grant path budgets
#
# The grant is decided in the cycle in which the list heads and the tracker's tag and room state
# settle, and the request queue pops its list heads with it in the same cycle. So one path runs
# from the request queue's registers through the tracker, the scheduler and back into the request
# queue, and the default shares add up to far more than one cycle there. On that path we give each
# net one crossing time, measured from the clock edge, and both sides take their budget from it.
# The driver's output delay is the period less the crossing time, and every reader's input delay
# is the crossing time, so the budgets on either side of a net add up to one period.
#
# The crossing times come from unit synthesis of each side against trial budgets: the request
# queue has its list heads out at 360 ps and needs the grant by 1380 ps, and the tracker, given the
# heads at 360 ps, has its tag and room state out by 810 ps. What is left between 810 ps and
# 1380 ps is the scheduler's. Only the tracker reads the granted head (bits 39 to 0 of the grant,
# below the direction, class and valid). It can take the head until about 1780 ps, and the
# scheduler has it out by about 1720 ps, so the head crosses at 1750 ps. Registered outputs that
# the scheduler reads (watchdog expiry, rates, link state, configuration) cross at 300 ps.
set crossing_heads 360
set crossing_status 810
set crossing_grant 1380
set crossing_grant_head 1750
set crossing_registered 300

# Ports of a pattern, or the bits of a range such as grant_o[44:40]
proc grant_path_port_list {pattern} {
  if {[regexp {^(\w+)\[(\d+):(\d+)\]$} $pattern -> name high low]} {
    set names {}
    for {set bit $low} {$bit <= $high} {incr bit} {
      lappend names "$name\[$bit\]"
    }
    return [get_ports $names]
  }
  return [get_ports $pattern]
}

# Port pattern, direction and crossing per unit
set grant_path_ports {
  tl_req_queue {
    head_o*         output  heads
    pop_i[44:40]    input   grant
    pop_i[39:0]     input   grant_head
  }
  tl_tracker {
    head_i*         input   heads
    head_status_o*  output  status
    ready_o         output  status
    grant_i[44:40]  input   grant
    grant_i[39:0]   input   grant_head
  }
  tl_sched {
    head_i*         input   heads
    head_status_i*  input   status
    trk_ready_i     input   status
    wd_expired_i*   input   registered
    cc_rate_i*      input   registered
    link_active_i   input   registered
    link_width_i*   input   registered
    cfg_i*          input   registered
    grant_o[44:40]  output  grant
    grant_o[39:0]   output  grant_head
  }
  tl_watchdog {
    head_i*         input   heads
    grant_i[44:40]  input   grant
    grant_i[39:0]   input   grant_head
    expired_o*      output  registered
  }
  tl_cc {
    rate_o*         output  registered
  }
  tl_link_ctrl {
    link_active_o   output  registered
    link_width_o*   output  registered
  }
  tl_csr {
    cfg_sched_o*    output  registered
  }
}

# Synthesis and the layout flow both export DESIGN_NAME. A unit that is not listed, or a run
# without the name, keeps the default shares.
set unit_name [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]

if {[dict exists $grant_path_ports $unit_name]} {
  foreach {pattern direction crossing} [dict get $grant_path_ports $unit_name] {
    set crossing_time [set crossing_$crossing]
    if {$direction eq "input"} {
      set_input_delay -max $crossing_time -clock clk_ports [grant_path_port_list $pattern]
    } else {
      set_output_delay -max [expr {$clock_period - $crossing_time}] -clock clk_ports \
        [grant_path_port_list $pattern]
    }
  }
}
