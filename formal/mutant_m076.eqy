# Run from this folder with eqy -f mutant_m076.eqy. Both copies start from the same register
# values and take reset at any cycle, and the slot RAM is a black box whose read data are free.
[options]
splitnets off

[gold]
read_slang --empty-blackboxes -D SYNTHESIS --top flm_slot_store ../rtl/flm_pkg.sv ../rtl/flm_secded_enc.sv ../rtl/flm_secded_dec.sv flm_formal_ram_box.sv ../rtl/flm_crc32_64.sv ../rtl/flm_slot_store.sv
prep -top flm_slot_store
memory_map
opt_clean
setundef -zero -init

[gate]
# Mutant M076 of the mutant table, applied to a copy in the work folder
exec -expect-return 0 -- sed "s/if (issue_tag.kind == TagHdr0) begin/if (!(issue_tag.kind == TagHdr0)) begin/" ../rtl/flm_slot_store.sv > mutant_m076/gate_slot_store.sv
exec -expect-return 0 -- grep -q "if (!(issue_tag.kind == TagHdr0)) begin" mutant_m076/gate_slot_store.sv
read_slang --empty-blackboxes -D SYNTHESIS --top flm_slot_store ../rtl/flm_pkg.sv ../rtl/flm_secded_enc.sv ../rtl/flm_secded_dec.sv flm_formal_ram_box.sv ../rtl/flm_crc32_64.sv mutant_m076/gate_slot_store.sv
prep -top flm_slot_store
memory_map
opt_clean
setundef -zero -init

[match flm_slot_store]
# The issue state, the read pipeline tags and hdr_ready_q stay unmatched, so that they are
# compared as one sequential block from their common start.
gold-nomatch hdr_ready_q
gate-nomatch hdr_ready_q
gold-nomatch state_q
gate-nomatch state_q
gold-nomatch state_d
gate-nomatch state_d
gold-nomatch tag_ram_q
gate-nomatch tag_ram_q
gold-nomatch tag_rd_q
gate-nomatch tag_rd_q
gold-nomatch tag_raw_q
gate-nomatch tag_raw_q
gold-nomatch tag_dec_q
gate-nomatch tag_dec_q
gold-nomatch issue_tag
gate-nomatch issue_tag
gold-nomatch issue_read
gate-nomatch issue_read
gold-nomatch issue_addr
gate-nomatch issue_addr
gold-nomatch pipe_empty
gate-nomatch pipe_empty

[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 900
