# Run by scripts/mutants.py (prove M076, or make mutants), which applies row M076 of the
# mutant table to the gate copy. Both copies start from the same register values and take
# reset at any cycle, and the slot RAM is a black box whose read data are free.
[options]
splitnets off

[gold]
read_slang --empty-blackboxes -D SYNTHESIS --top flm_slot_store gold/rtl/flm_pkg.sv gold/rtl/flm_secded_enc.sv gold/rtl/flm_secded_dec.sv formal/flm_formal_ram_box.sv gold/rtl/flm_crc32_64.sv gold/rtl/flm_slot_store.sv
prep -top flm_slot_store
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang --empty-blackboxes -D SYNTHESIS --top flm_slot_store gate/rtl/flm_pkg.sv gate/rtl/flm_secded_enc.sv gate/rtl/flm_secded_dec.sv formal/flm_formal_ram_box.sv gate/rtl/flm_crc32_64.sv gate/rtl/flm_slot_store.sv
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

# Most partitions are combinational, and the SAT strategy proves them in one Yosys run
# each. The rest go to PDR.
[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
xprop off
timeout 900
