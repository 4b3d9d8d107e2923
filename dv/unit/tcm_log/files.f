rtl/flm_pkg.sv
rtl/flm_ram_1p.sv
rtl/flm_secded_enc.sv
rtl/flm_secded_dec.sv
rtl/flm_tcm_tap.sv
rtl/flm_undo_log.sv
dv/unit/tcm_log/tb_tcm_log.sv
dv/unit/tcm_log/flm_sva_tcm_log.sv
