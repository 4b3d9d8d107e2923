# CLOCK
set clk_period 12.5
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Jitter and the skew of a clock tree that is not built yet.
set_clock_uncertainty -setup 0.25 [get_clocks clk_i]
set_clock_uncertainty -hold 0.05 [get_clocks clk_i]

# PORT BUDGETS
# The cores, the CAN controller copies, the system interconnect and the APB
# master are registered logic on the same clock. Each side of a port gets 30 %
# of the cycle. The minimum input delay is the clock to output of the fastest
# source register at the fast corner, and the minimum output delay is minus the
# hold time of the receiving register.
set io_in_max [expr {0.30 * $clk_period}]
set io_in_min 0.10
set io_out_max [expr {0.30 * $clk_period}]
set io_out_min -0.05

# The TCM is a bank of SRAM macros with a read mux behind them. Its read data
# arrives after the clock to output of a 1024-deep macro (7.35 ns slow, 2.64 ns
# fast) plus the mux, and its inputs need the macro setup (about 1.05 ns slow)
# and hold (about 0.41 ns fast) plus the bank decode.
set tcm_in_max 8.0
set tcm_in_min 2.6
set tcm_out_max 2.5
set tcm_out_min -0.45

# CLOCK AT THE NEIGHBOURS
# The neighbours sit on the same balanced clock tree, so every port delay is
# referenced to a leaf of it, the first flop of the reset synchronizer. The
# delays read as before while the clock is ideal and move with the insertion
# delay once it is propagated. The fixed latency of a virtual clock would not.
set clock_leaf {}
foreach pin [all_registers -clock_pins] {
  if {[regexp {(^|[./])u_rst_sync[./]sync_q.0.} [get_full_name $pin]]} {
    set clock_leaf $pin
    break
  }
}
if {$clock_leaf eq {}} {
  error "flm_top.sdc: no clock pin of the reset synchronizer found"
}
set at_leaf [list -clock clk_i -reference_pin $clock_leaf]

set data_inputs [all_inputs -no_clocks]

set_input_delay {*}$at_leaf -max $io_in_max $data_inputs
set_input_delay {*}$at_leaf -min $io_in_min $data_inputs
set_output_delay {*}$at_leaf -max $io_out_max [all_outputs]
set_output_delay {*}$at_leaf -min $io_out_min [all_outputs]

set tcm_rsp [get_ports {tcm_mem_rsp_i* chk_tcm_mem_rsp_i*}]
set tcm_req [get_ports {tcm_mem_req_o* chk_tcm_mem_req_o*}]
set_input_delay {*}$at_leaf -max $tcm_in_max $tcm_rsp
set_input_delay {*}$at_leaf -min $tcm_in_min $tcm_rsp
set_output_delay {*}$at_leaf -max $tcm_out_max $tcm_req
set_output_delay {*}$at_leaf -min $tcm_out_min $tcm_req

# DRIVE AND LOAD
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.006 [all_outputs]

# EXCEPTIONS
# rst_ni reaches only the two flops of the reset synchronizer, which assert at
# once and release through their own second stage, so the recovery check of
# the external reset against the clock is not timed.
set_false_path -from [get_ports rst_ni]

# CAN RXD and the external interrupts are asynchronous and each enters one
# two-flop synchronizer, so the path into its first stage is not timed.
set_false_path -from [get_ports {can_rxd_i* irq_i*}]

# TXD is a gate on the guardian flops and the checker copy TX, so a checker
# bit reaches the pin in the cycle it is driven. The path through the block is
# held to 2.5 ns on top of the two port budgets, which keeps the two-clock
# transmit delay exact at the pin. The limit is set as the output delay of
# can_txd_o rather than as a maximum delay between the ports, because a
# maximum delay adds the insertion delay at the input and not at the output.
# The guardian flops then have the same 6.25 ns to reach the pin.
set txd_through 2.5
set_output_delay {*}$at_leaf -max [expr {$clk_period - $io_in_max - $txd_through}] \
  [get_ports can_txd_o*]
