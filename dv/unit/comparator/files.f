rtl/flm_pkg.sv
rtl/flm_lockstep_shell.sv
rtl/flm_comparator.sv
rtl/flm_fault.sv
rtl/flm_mode_ctrl.sv
rtl/flm_selftest.sv
dv/unit/comparator/tb_comparator.sv
