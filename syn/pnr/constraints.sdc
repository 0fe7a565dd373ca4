# Sarria-NPU unit constraints (ASAP7 times in ps)

current_design $::env(DESIGN_NAME)

set clk_period 2220
create_clock -name clk -period $clk_period [get_ports clk]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4.0 [all_outputs]

# Port budgets as fractions of the period: max input, min input, max output, min output
# The APB, AXI, reset and interrupt ports keep the budgets of the sn_top
# constraints, so a unit that owns them is held to the same numbers.
set budgets {
  apb {0.30 0.05 0.30 -0.05}
  axi {0.50 0.05 0.50 -0.05}
  reset {0.20 0.05 0.20 -0.05}
  unit {0.50 0.05 0.50 -0.05}
  flop {0.10 0.05 0.50 -0.05}
}

# Unit boundary
# Every interface port (job.valid) meets a port of another unit on the same
# clock, so a path across the boundary gets half the period on each side.
# Every unit promises its outputs hold for 5 % of the period and expects the
# same of its inputs.
#
# nrm_scale is laid out alone, but inside sn_nrm its in_sum and in_valid come
# straight from flops of sn_nrm_sumsq, which feed its digit multipliers in the
# same cycle. Those two inputs get the delay of a flop output, not half the
# period. head_post is the same case: its a_row, a_g and a_valid are flops of
# sn_head_dot and its m a flop of sn_head, and a_row feeds the a m multiply.
proc port_group { name } {
  if { [regexp {^(psel|penable|pwrite|paddr|pwdata|pstrb|pprot|prdata|pready|pslverr)(\[|$)} $name] } {
    return apb
  }
  if { [string match m_axi_* $name] } {
    return axi
  }
  if { $name eq "rst_n" || $name eq "irq" } {
    return reset
  }
  if { $::env(DESIGN_NAME) eq "sn_nrm_scale" && [regexp {^in_(sum|valid)(\[|$)} $name] } {
    return flop
  }
  if { $::env(DESIGN_NAME) eq "sn_head_post" && [regexp {^(a_row|a_g|a_valid|m)(\[|$)} $name] } {
    return flop
  }
  return unit
}

foreach port [get_ports *] {
  set name [get_full_name $port]
  if { $name eq "clk" } {
    continue
  }
  lassign [dict get $budgets [port_group $name]] in_max in_min out_max out_min
  if { [get_property $port direction] eq "input" } {
    set_input_delay -max [expr {$in_max * $clk_period}] -clock clk $port
    set_input_delay -min [expr {$in_min * $clk_period}] -clock clk $port
  } else {
    set_output_delay -max [expr {$out_max * $clk_period}] -clock clk $port
    set_output_delay -min [expr {$out_min * $clk_period}] -clock clk $port
  }
}

# Port-to-port paths
# sn_csr answers APB without wait states, so prdata and pslverr are decoded
# from the access in the same cycle and get the 888 ps left between the APB
# budgets. STATUS.BUSY and the refused ring writes read ring.busy from sn_cmd,
# which leaves 444 ps between the unit and APB budgets.
#
# No other unit has a path from an input port to an output port, and
# make pnr-ports fails if one appears.
