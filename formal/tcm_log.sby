[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14
multiclock off

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top flm_formal_tcm_log flm_pkg.sv flm_secded_enc.sv flm_secded_dec.sv flm_ram_1p.sv flm_tcm_tap.sv flm_undo_log.sv flm_formal_tcm_log.sv
prep -top flm_formal_tcm_log

[files]
../rtl/flm_pkg.sv
../rtl/flm_secded_enc.sv
../rtl/flm_secded_dec.sv
../rtl/flm_ram_1p.sv
../rtl/flm_tcm_tap.sv
../rtl/flm_undo_log.sv
flm_formal_tcm_log.sv
