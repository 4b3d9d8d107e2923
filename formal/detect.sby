[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8
multiclock off

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top flm_formal_detect flm_pkg.sv flm_comparator.sv flm_fault.sv flm_formal_detect.sv
prep -top flm_formal_detect

[files]
../rtl/flm_pkg.sv
../rtl/flm_comparator.sv
../rtl/flm_fault.sv
flm_formal_detect.sv
