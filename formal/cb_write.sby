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
read_slang -D FORMAL -D SYNTHESIS --top flm_formal_cb_write flm_pkg.sv flm_ram_1r1w.sv flm_cb_write.sv flm_formal_cb_write.sv
prep -top flm_formal_cb_write

[files]
../rtl/flm_pkg.sv
../rtl/flm_ram_1r1w.sv
../rtl/flm_cb_write.sv
flm_formal_cb_write.sv
