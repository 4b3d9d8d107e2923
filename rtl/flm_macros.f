rtl/flm_ram_1p_macro.sv
rtl/flm_ram_2p_macro.sv
