[tasks]
prove
codec
bmc
cover

[options]
prove: mode prove
prove: depth 2
codec: mode prove
codec: depth 2
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14
multiclock off

[engines]
prove: smtbmc bitwuzla
codec: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D FORMAL_CUT_DECODER -D SYNTHESIS --top flm_formal_tcm_log flm_pkg.sv flm_secded_enc.sv flm_secded_dec.sv flm_ram_1p.sv flm_tcm_tap.sv flm_undo_log.sv flm_formal_tcm_log.sv
prove: prep -top flm_formal_tcm_log
prove: cutpoint flm_undo_log/u_dec
codec: read_slang -D FORMAL -D SYNTHESIS -G DataW=95 --top flm_formal_secded flm_secded_enc.sv flm_secded_dec.sv flm_formal_secded.sv
codec: prep -top flm_formal_secded
bmc: read_slang -D FORMAL -D SYNTHESIS --top flm_formal_tcm_log flm_pkg.sv flm_secded_enc.sv flm_secded_dec.sv flm_ram_1p.sv flm_tcm_tap.sv flm_undo_log.sv flm_formal_tcm_log.sv
bmc: prep -top flm_formal_tcm_log
cover: read_slang -D FORMAL -D SYNTHESIS --top flm_formal_tcm_log flm_pkg.sv flm_secded_enc.sv flm_secded_dec.sv flm_ram_1p.sv flm_tcm_tap.sv flm_undo_log.sv flm_formal_tcm_log.sv
cover: prep -top flm_formal_tcm_log

[files]
../rtl/flm_pkg.sv
../rtl/flm_secded_enc.sv
../rtl/flm_secded_dec.sv
../rtl/flm_ram_1p.sv
../rtl/flm_tcm_tap.sv
../rtl/flm_undo_log.sv
flm_formal_secded.sv
flm_formal_tcm_log.sv
