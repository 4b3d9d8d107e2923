# CLOCK PIN
# The clock enters at the middle of the south edge, so the path from the pin
# to the root of the tree at the core center is as short as any edge allows.
set die [[ord::get_db_block] getDieArea]
set middle [ord::dbu_to_microns [expr {([$die xMin] + [$die xMax]) / 2}]]
place_pin -pin_name clk_i -layer Metal2 -location [list $middle 0] -force_to_die_boundary

# TCM DATA PINS
# The TCM read data reaches the core's response port and the TCM write data
# in the same cycle, within 0.5 ns and 1.75 ns of the port budgets. The pins
# of each data bit are placed together, so the logic between them stays short.
# The write data sits above the strobes in the TCM request.
set data_width [llength [get_ports {tcm_mem_rsp_i[*]}]]
set strobe_width [expr {$data_width / 8}]
set main_pins {}
set checker_pins {}
for {set bit 0} {$bit < $data_width} {incr bit} {
  lappend main_pins "tcm_mem_rsp_i\[$bit\]" "main_tcm_rsp_o\[$bit\]" \
    "tcm_mem_req_o\[[expr {$strobe_width + $bit}]\]"
  lappend checker_pins "chk_tcm_mem_rsp_i\[$bit\]" "chk_tcm_rsp_o\[$bit\]"
}
set_io_pin_constraint -group -order -pin_names $main_pins
set_io_pin_constraint -group -order -pin_names $checker_pins
