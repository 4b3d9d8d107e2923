# PORT LOOKUP
# Bits of the ports whose names match any of the patterns
proc flm_ports {args} {
  set names {}
  foreach bterm [[ord::get_db_block] getBTerms] {
    set name [$bterm getName]
    regsub {\[[0-9]+\]$} $name {} port
    foreach pattern $args {
      if {[string match $pattern $port]} {
        lappend names $name
        break
      }
    }
  }
  if {[llength $names] == 0} {
    error "io.tcl: no port matches $args"
  }
  return $names
}

# One ordered group per block in a region of its own, because groups of a
# few pins each leave gaps that no later group fits.
proc flm_block {region names} {
  set_io_pin_constraint -region $region -pin_names $names
  set_io_pin_constraint -group -order -pin_names $names
}

# PIN REGIONS
# Regions are in microns along the edges of the 2,400 by 2,800 um die of
# config.mk. The macro rows of macros.tcl take the north edge up to about
# x = 2,190 and the south edge up to about x = 2,120, and stand against the
# west edge, so the west pins keep between them (y = 100 to 2,650) and the
# east edge takes the most. The pins are placed again after global
# placement, and the constraints are stored in the database, so both
# placements keep them.

# Field offsets of the packed request structs, lowest field first
set strb_w 8
set data_w 64
set tcm_aw 15
set req_wdata $strb_w
set req_addr [expr {$strb_w + $data_w}]
set req_write [expr {$req_addr + $tcm_aw}]
set req_valid [expr {$req_write + 1}]
set mem_waddr [expr {$strb_w + $data_w}]
set mem_we [expr {$mem_waddr + $tcm_aw}]
set mem_raddr [expr {$mem_we + 1}]
set mem_re [expr {$mem_raddr + $tcm_aw}]

# EAST EDGE: TCM PORTS
# North of the east edge, below the undo log end of the north row, next to
# the write tap. Each data bit keeps the macro read data, the core's read
# data and both write data bits together, because the read data reaches the
# core's response port through one gate in the cycle it arrives, with 0.5 ns
# of logic budget. The checker's split-mode port is laid out the same way.
foreach {region core_req core_rsp mem_req mem_rsp} {
  right:1825-2305 main_tcm_req_i main_tcm_rsp_o tcm_mem_req_o tcm_mem_rsp_i
  right:1335-1815 chk_tcm_req_i chk_tcm_rsp_o chk_tcm_mem_req_o chk_tcm_mem_rsp_i
} {
  set block {}
  for {set bit 0} {$bit < $data_w} {incr bit} {
    set field [expr {$req_wdata + $bit}]
    lappend block "$mem_rsp\[$bit\]" "$core_rsp\[$bit\]" "$core_req\[$field\]" \
      "$mem_req\[$field\]"
  }
  for {set bit 0} {$bit < $strb_w} {incr bit} {
    lappend block "$core_req\[$bit\]" "$mem_req\[$bit\]"
  }
  for {set bit 0} {$bit < $tcm_aw} {incr bit} {
    lappend block "$core_req\[[expr {$req_addr + $bit}]\]" \
      "$mem_req\[[expr {$mem_raddr + $bit}]\]" "$mem_req\[[expr {$mem_waddr + $bit}]\]"
  }
  lappend block "$core_req\[$req_valid\]" "$core_req\[$req_write\]" "$mem_req\[$mem_re\]" \
    "$mem_req\[$mem_we\]" "$core_rsp\[$data_w\]" "$core_rsp\[[expr {$data_w + 1}]\]"
  flm_block $region $block
}

# EAST EDGE: THIRD HALF TCM REQUESTS
# Above the TCM ports of the main and the checker. They go to the comparator
# alone.
set_io_pin_constraint -region right:2315-2455 -pin_names [flm_ports thd_tcm_req_i]

# EAST EDGE: MAIN AXI4 SLAVE AND SYSTEM MASTER
# Below the TCM ports, beside the commit buffer at the east end of the beat
# row, the slave port above the master port.
set_io_pin_constraint -region right:900-1320 -pin_names [flm_ports main_axi_req_i main_axi_rsp_o]
set_io_pin_constraint -region right:470-890 -pin_names [flm_ports axi_req_o axi_rsp_i]

# EAST AND SOUTH EDGES: CAN
# The CAN pins wrap the south-east corner. TXD is gated by the checker copy's
# and the third copy's TX in the same cycle, so each channel's three pins
# sit side by side.
set_io_pin_constraint -region right:60-460 \
  -pin_names [flm_ports main_can_* chk_can_rx_o chk_can_ctl_o chk_can_reg_o can_rxd_i]
set block {}
for {set bit 0} {$bit < 4} {incr bit} {
  lappend block "chk_can_tx_i\[$bit\]" "thd_can_tx_i\[$bit\]" "can_txd_o\[$bit\]"
}
flm_block right:30-50 $block

# SOUTH EDGE: CLOCK, RESETS, APB AND SAFETY OUTPUTS
# East of the 8-bit slot tile at the end of the beat row
set_io_pin_constraint -region bottom:2150-2370 \
  -pin_names [flm_ports clk_i rst_ni main_rst_no chk_rst_no thd_rst_no main_irq_o chk_irq_o \
    irq_i apb_req_i apb_rsp_o err_o irq_o rst_req_o]

# WEST EDGE: CHECKER AXI4 SLAVE, TRACES AND CORE CONTROL
# Between the macro rows. The checker's slave port and its split-mode
# pass-through to the system sit with each output bit beside the input bit
# that drives it, requests in the north half and responses below them. The
# retire traces, the core status and control and the checkpoint and restore
# streams of both halves take the south half, next to the comparator and the
# checkpoint controller.
set block {}
for {set bit 0} {$bit < 200} {incr bit} {
  lappend block "chk_axi_req_i\[$bit\]" "chk_axi_req_o\[$bit\]"
}
flm_block left:1420-2000 $block
set block {}
for {set bit 0} {$bit < 82} {incr bit} {
  lappend block "chk_axi_rsp_i\[$bit\]" "chk_axi_rsp_o\[$bit\]"
}
flm_block left:1170-1410 $block
set_io_pin_constraint -region left:190-1160 \
  -pin_names [flm_ports main_retire_i chk_retire_i main_stat_i chk_stat_i main_ctrl_o chk_ctrl_o]

# WEST EDGE: THIRD HALF REQUESTS, TRACE AND STATUS
# Above the checker's slave port, up to the slot tile at the west end of the
# north row. They go to the comparator alone, as the checker's do.
set_io_pin_constraint -region left:2010-2650 \
  -pin_names [flm_ports thd_axi_req_i thd_retire_i thd_stat_i]
