# Input and output delays of each unit, from its connections in kg_top
#
# An input driven straight from a flop in the neighbouring unit gets that
# flop's clock-to-output (flop_delay). An input whose driver passes logic after
# its last register gets half of the period (split_delay), and so does every
# output towards another unit, so that two units sharing a path each have half
# of it. An input listed with a number gets the delay measured at the
# neighbour's output instead. kg_top's own pins keep the block's budget of 0.4
# of the period. syn/constraint.sdc gives rst_n a flop's delay, because it
# comes from the reset synchronizer, and leaves pps and the synchronizer's own
# input untimed.

# sg13g2_dfrbpq_1 at the slow corner: 0.254 ns clock to Q into four flop inputs
set flop_delay 0.30

# Per unit: pins (kg_top ports), logic (inputs whose driver passes logic, or
# port and measured delay pairs). Every other data input comes from a flop.
# The measured delays are the latest arrivals at the driving output in the
# driver's own run, with half the period on its own logic-driven inputs, on
# the netlists of the README's table (kg_host, kg_coh, kg_loop, kg_handover
# and kg_code_mem).
set unit_budgets [dict create]

dict set unit_budgets kg_rst_sync pins {}
dict set unit_budgets kg_rst_sync logic {}

dict set unit_budgets kg_fe pins {adc_i adc_q adc_valid gain}
dict set unit_budgets kg_fe logic {rd_req 0.27 rd_req_valid 0.24}

dict set unit_budgets kg_code_mem pins {}
dict set unit_budgets kg_code_mem logic {
  rd_valid rd_addr sec_rd_valid sec_rd_addr host_req 0.27 host_req_valid 0.24
}

dict set unit_budgets kg_corr pins {}
dict set unit_budgets kg_corr logic {
  code_rd_grant 0.38 sec_rd_grant 0.38 loop_cmd 3.87 loop_cmd_valid 3.79 lock_cmd_valid
  handover_cmd 0.34 handover_cmd_valid 0.99 acq_cmd acq_cmd_valid dump_ready 0.50
  probe_req 1.76 probe_req_valid 0.97
}

dict set unit_budgets kg_coh pins {}
dict set unit_budgets kg_coh logic {ctrl txn_ready}

dict set unit_budgets kg_disc pins {}
dict set unit_budgets kg_disc logic {coh_txn_valid 0.25 txn_ready}

dict set unit_budgets kg_lock pins {}
dict set unit_budgets kg_lock logic {
  chan_active chan_gen disc_txn disc_txn_valid txn_ready 0.77 cmd_ready reacq_job_ready
  ho_req_ready 1.85
}

dict set unit_budgets kg_loop pins {}
dict set unit_budgets kg_loop logic {txn_valid cmd_ready tbl_req 0.27 tbl_req_valid 0.24}

dict set unit_budgets kg_handover pins {}
dict set unit_budgets kg_handover logic {lock_flags host_cmd_valid probe_req_ready cmd_ready}

dict set unit_budgets kg_acq pins {}
dict set unit_budgets kg_acq logic {
  sample sample_valid chan_job_valid code_rd_grant 0.38
  cmd_ready rd_req 0.24 rd_req_valid 0.24
}

dict set unit_budgets kg_meas pins {e1_valid}
dict set unit_budgets kg_meas logic {lock_flags rec_ready 2.03}

dict set unit_budgets kg_host pins {s_axil_req s_axil_rsp m_axi_req m_axi_rsp irq}
dict set unit_budgets kg_host logic {
  chan_active chan_gen lock_flags host_cmd_ready ho_req_ready 2.06 acq_job_ready
  acq_rd_req_ready acq_rd_rsp code_req_ready 0.37 fe_e1_events fe_e5a_events ext_events
  trk_events acq_events
}

# A lane's inputs come from its group's bcast register and the replica delay
# line, and its dump outputs feed the group's OR tree. The flat run of kg_acq
# at 32 lanes (kg_acq_small) times those paths whole.
dict set unit_budgets kg_acq_lane parent kg_acq
dict set unit_budgets kg_acq_lane pins {}
dict set unit_budgets kg_acq_lane logic {}

# An engine's ports connect inside kg_corr, which no run times, so the engine
# keeps the block's budget on every port but those listed under flops, which
# kg_corr drives straight from a register (the tick phase from kg_meas, the
# sample from held_sample and the command from the router's bus register)
dict set unit_budgets kg_corr_engine part 1
dict set unit_budgets kg_corr_engine flops {tick_phase sample cmd}

# Ports of a netlist are flattened, so a name matches the port itself or
# every bit of it
proc budget_ports {names} {
  set ports {}
  foreach name $names {
    set found [get_ports -quiet $name]
    if {[llength $found] == 0} {
      set found [get_ports -quiet "${name}\[*\]"]
    }
    if {[llength $found] == 0} {
      error "port budget names $name, which the netlist does not have"
    }
    set ports [concat $ports $found]
  }
  return $ports
}

proc apply_budgets {unit} {
  global unit_budgets flop_delay
  if {![dict exists $unit_budgets $unit]} {
    error "no port budgets for $unit in syn/budgets.tcl"
  }
  set period [get_property [get_clocks clk] period]
  set pin_delay [expr {0.4 * $period}]
  set split_delay [expr {0.5 * $period}]
  set data_in [delete_from_list [all_inputs] [get_ports -quiet {clk rst_n rst_async_n pps}]]
  set budget [dict get $unit_budgets $unit]

  if {[dict exists $budget part]} {
    set_input_delay -max $pin_delay -clock clk $data_in
    set_output_delay -max $pin_delay -clock clk [all_outputs]
    if {[dict exists $budget flops]} {
      set_input_delay -max $flop_delay -clock clk [budget_ports [dict get $budget flops]]
    }
    return "part"
  }

  set_input_delay -max $flop_delay -clock clk $data_in
  set_output_delay -max $split_delay -clock clk [all_outputs]

  set logic [dict get $budget logic]
  set index 0
  while {$index < [llength $logic]} {
    set name [lindex $logic $index]
    set next [lindex $logic [expr {$index + 1}]]
    if {$next ne "" && [string is double -strict $next]} {
      set_input_delay -max $next -clock clk [budget_ports $name]
      incr index 2
    } else {
      set_input_delay -max $split_delay -clock clk [budget_ports $name]
      incr index
    }
  }

  foreach name [dict get $budget pins] {
    foreach port [budget_ports $name] {
      if {[get_property $port direction] eq "input"} {
        set_input_delay -max $pin_delay -clock clk $port
      } else {
        set_output_delay -max $pin_delay -clock clk $port
      }
    }
  }
  if {[dict exists $budget parent]} {
    return [dict get $budget parent]
  }
  return "kg_top"
}
