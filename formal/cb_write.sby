[tasks]
bmc
codec
cover

[options]
bmc: mode bmc
bmc: depth 21
codec: mode prove
codec: depth 2
cover: mode cover
cover: depth 21
multiclock off

[engines]
bmc: abc bmc3
codec: smtbmc bitwuzla
cover: smtbmc yices

[script]
bmc: read_slang -D FORMAL -D FORMAL_CUT_DECODER -D FORMAL_CUT_PAGE -D SYNTHESIS --top flm_formal_cb_write flm_pkg.sv flm_secded_enc.sv flm_secded_dec.sv flm_ram_1r1w.sv flm_cb_beats.sv flm_cb_cmd.sv flm_cb_done.sv flm_cb_page.sv flm_cb_aw_queue.sv flm_cb_release.sv flm_cb_write.sv flm_formal_cb_write.sv
bmc: prep -top flm_formal_cb_write
bmc: cutpoint flm_cb_beats/u_beat_dec
bmc: cutpoint flm_cb_cmd/u_cmd_dec
bmc: cutpoint flm_formal_cb_write/w:u_dut.page flm_formal_cb_write/w:u_dut.page_par flm_formal_cb_write/w:u_dut.error_burst_flags flm_formal_cb_write/w:u_dut.split_flags flm_formal_cb_write/w:u_dut.split_n_flags flm_formal_cb_write/w:u_dut.done flm_formal_cb_write/w:u_dut.done_n
codec: read_slang -D FORMAL -D SYNTHESIS -G DataW=72 --top flm_formal_secded flm_secded_enc.sv flm_secded_dec.sv flm_formal_secded.sv
codec: prep -top flm_formal_secded
cover: read_slang -D FORMAL -D SYNTHESIS --top flm_formal_cb_write flm_pkg.sv flm_secded_enc.sv flm_secded_dec.sv flm_ram_1r1w.sv flm_cb_beats.sv flm_cb_cmd.sv flm_cb_done.sv flm_cb_page.sv flm_cb_aw_queue.sv flm_cb_release.sv flm_cb_write.sv flm_formal_cb_write.sv
cover: prep -top flm_formal_cb_write

[files]
../rtl/flm_pkg.sv
../rtl/flm_secded_enc.sv
../rtl/flm_secded_dec.sv
../rtl/flm_ram_1r1w.sv
../rtl/flm_cb_beats.sv
../rtl/flm_cb_cmd.sv
../rtl/flm_cb_done.sv
../rtl/flm_cb_page.sv
../rtl/flm_cb_aw_queue.sv
../rtl/flm_cb_release.sv
../rtl/flm_cb_write.sv
flm_formal_secded.sv
flm_formal_cb_write.sv
