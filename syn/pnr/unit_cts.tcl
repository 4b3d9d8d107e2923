# HOLD REPAIR BUDGET
# Every port of a unit carries a hold check against a leaf of the clock tree,
# and with the 0.2 ns margin most port endpoints of a small unit take one or
# two delay cells. In the self-test, which has a port for every three cells,
# that exceeds the stock cap of 20 % of the instances, and the repair stops
# with RSZ-0060. The cap is raised to the unit's own instance count instead of
# lowering the margin. Setup and hold targets are unchanged.
rename repair_timing_helper flm_stock_repair_timing_helper

proc repair_timing_helper {args} {
  flm_stock_repair_timing_helper {*}$args -max_buffer_percent 100
}
