rtl/flm_pkg.sv
rtl/flm_ram_1r1w.sv
rtl/flm_secded_enc.sv
rtl/flm_secded_dec.sv
rtl/flm_cb_beats.sv
rtl/flm_cb_cmd.sv
rtl/flm_cb_done.sv
rtl/flm_cb_page.sv
rtl/flm_cb_aw_queue.sv
rtl/flm_cb_release.sv
rtl/flm_cb_write.sv
rtl/flm_cb_read.sv
rtl/flm_can_bridge.sv
rtl/flm_commit_buf.sv
dv/unit/commit_buf/tb_commit_buf.sv
dv/unit/commit_buf/flm_sva_cb_write.sv
