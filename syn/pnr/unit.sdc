# CLOCK
set clk_period 12.5
create_clock -name clk_i -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 0.25 [get_clocks clk_i]
set_clock_uncertainty -hold 0.05 [get_clocks clk_i]

# BLOCK PORT BUDGETS
# A unit port that is a port of flm_top keeps the budget of the block SDC:
# 30 % of the cycle on each side of an ordinary port, the TCM macro bank
# figures on the TCM ports, and the TXD limit on the guardian pins.
set io_in_max [expr {0.30 * $clk_period}]
set io_in_min 0.10
set io_out_max [expr {0.30 * $clk_period}]
set io_out_min -0.05
set tcm_in_max 8.0
set tcm_in_min 2.6
set tcm_out_max 2.5
set tcm_out_min -0.45
set txd_through 2.5

# The TCM read data reaches the lockstep shell through the forward mux of the
# write tap, which the block SDC gives what is left of the cycle after the
# 3.75 ns output budget of main_tcm_rsp_o.
set tcm_fwd_in_max [expr {$clk_period - 0.25 - $io_out_max}]

# UNIT PORT BUDGETS
# A port between two units gets 20 % of the cycle on the far side, in both
# directions. Most unit outputs are registers, so the far side of a port is
# usually a clock to output and a wire across the core. The budgets of a path
# with logic in both units add up to less than the cycle, so such paths
# (the halt, hold and fault decisions of the next cycle among them) are timed
# whole only by the block's synthesis timing. Half the cycle on each side
# would fail paths that pass in the block, for example the checkpoint timer
# compare, which takes 9.5 ns behind a configuration register.
set unit_in_max [expr {0.20 * $clk_period}]
set unit_in_min 0.10
set unit_out_max [expr {0.20 * $clk_period}]
set unit_out_min -0.05

# Unit ports that are ports of flm_top, by budget
set block_ports {
  flm_regs {
    io {apb_req_i apb_rsp_o irq_o}
  }
  flm_lockstep_shell {
    io {main_rst_no chk_rst_no main_irq_o main_can_ctl_o chk_axi_rsp_o chk_tcm_rsp_o
      chk_ctrl_o chk_irq_o chk_can_rx_o chk_can_ctl_o chk_can_reg_o chk_axi_req_i
      chk_axi_req_o chk_axi_rsp_i chk_tcm_req_i main_axi_req_i main_tcm_req_i
      main_retire_i main_stat_i main_can_tx_i thd_rst_no}
    tcm {chk_tcm_mem_req_o chk_tcm_mem_rsp_i}
    tcm_fwd {main_tcm_rsp_i}
  }
  flm_comparator {
    io {chk_axi_req_i chk_tcm_req_i chk_retire_i chk_stat_i chk_can_tx_i thd_axi_req_i
      thd_tcm_req_i thd_retire_i thd_stat_i thd_can_tx_i}
  }
  flm_fault {
    io {rst_req_o err_o}
  }
  flm_tcm_tap {
    io {main_tcm_req_i main_tcm_rsp_o}
    tcm {tcm_mem_req_o tcm_mem_rsp_i}
  }
  flm_undo_log {
    io {log_snap_i}
  }
  flm_ckpt_ctrl {
    io {main_stat_i snap_req_o ckpt_ready_o}
  }
  flm_rollback {
    io {restore_ready_i restore_valid_o restore_data_o restore_last_o}
  }
  flm_commit_buf {
    io {main_axi_req_i main_axi_rsp_o axi_req_o axi_rsp_i main_can_reg_o main_can_reg_i
      log_snap_i}
  }
  flm_can_guardians {
    io {main_can_tx_i chk_can_tx_i thd_can_tx_i}
    txd {can_txd_o}
  }
  flm_synchronizers {
    async {rst_ni can_rxd_i irq_i}
  }
}

# CLOCK AT THE NEIGHBOURS
# The other units and the block's neighbours hang on the same balanced tree,
# so every port delay is referenced to a leaf of it, the clock pin of the
# unit's first register by name, as the block SDC does with the reset
# synchronizer.
set clock_pins {}
foreach pin [all_registers -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
set clock_pins [lsort $clock_pins]
if {[llength $clock_pins] == 0} {
  error "unit.sdc: no register in $::env(DESIGN_NAME)"
}
set at_leaf [list -clock clk_i -reference_pin [get_pins [lindex $clock_pins 0]]]

# Bits of the named ports in one direction (a bus name gives its bits)
proc flm_unit_ports {names direction} {
  set ports {}
  foreach name $names {
    set found [get_ports -quiet $name]
    if {[llength $found] == 0} {
      error "unit.sdc: no port $name in $::env(DESIGN_NAME)"
    }
    foreach port $found {
      if {[get_property $port direction] eq $direction} {
        lappend ports $port
      }
    }
  }
  return $ports
}

proc flm_delays {ports check min_max delay} {
  if {[llength $ports] == 0} {
    return
  }
  upvar at_leaf at_leaf
  if {$check eq "input"} {
    set_input_delay {*}$at_leaf -$min_max $delay $ports
  } else {
    set_output_delay {*}$at_leaf -$min_max $delay $ports
  }
}

set data_inputs [all_inputs -no_clocks]
flm_delays $data_inputs input max $unit_in_max
flm_delays $data_inputs input min $unit_in_min
flm_delays [all_outputs] output max $unit_out_max
flm_delays [all_outputs] output min $unit_out_min

set classes {}
if {[dict exists $block_ports $::env(DESIGN_NAME)]} {
  set classes [dict get $block_ports $::env(DESIGN_NAME)]
}
dict for {class names} $classes {
  set inputs [flm_unit_ports $names input]
  set outputs [flm_unit_ports $names output]
  switch $class {
    io {
      flm_delays $inputs input max $io_in_max
      flm_delays $inputs input min $io_in_min
      flm_delays $outputs output max $io_out_max
      flm_delays $outputs output min $io_out_min
    }
    tcm {
      flm_delays $inputs input max $tcm_in_max
      flm_delays $inputs input min $tcm_in_min
      flm_delays $outputs output max $tcm_out_max
      flm_delays $outputs output min $tcm_out_min
    }
    tcm_fwd {
      flm_delays $inputs input max $tcm_fwd_in_max
      flm_delays $inputs input min $tcm_in_min
    }
    txd {
      # The TXD limit of the block SDC, set as the output delay
      flm_delays $outputs output max [expr {$clk_period - $io_in_max - $txd_through}]
      flm_delays $outputs output min $io_out_min
    }
    async {
      # The external reset and the asynchronous inputs enter their
      # synchronizers only, as in the block SDC.
      set_false_path -from $inputs
    }
    default {
      error "unit.sdc: unknown budget $class"
    }
  }
}

# DRIVE AND LOAD
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.006 [all_outputs]
