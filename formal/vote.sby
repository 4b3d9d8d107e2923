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
read_slang -D FORMAL -D SYNTHESIS --top flm_formal_vote flm_pkg.sv flm_comparator.sv flm_fault.sv flm_formal_vote.sv
prep -top flm_formal_vote

[files]
../rtl/flm_pkg.sv
../rtl/flm_comparator.sv
../rtl/flm_fault.sv
flm_formal_vote.sv
