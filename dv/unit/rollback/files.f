rtl/flm_pkg.sv
rtl/flm_secded_enc.sv
rtl/flm_secded_dec.sv
rtl/flm_ram_1p.sv
rtl/flm_crc32_64.sv
rtl/flm_slot_store.sv
rtl/flm_ckpt_ctrl.sv
rtl/flm_rollback.sv
dv/unit/rollback/tb_rollback.sv
