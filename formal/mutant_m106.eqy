# Run by scripts/mutants.py (prove M106, or make mutants), which applies row M106 of the
# mutant table to the gate copy. Both copies start from the same register values and take
# reset at any cycle.
[options]
splitnets off

[gold]
read_slang -D SYNTHESIS --top flm_cb_read gold/rtl/flm_pkg.sv gold/rtl/flm_cb_read.sv
prep -top flm_cb_read
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --top flm_cb_read gate/rtl/flm_pkg.sv gate/rtl/flm_cb_read.sv
prep -top flm_cb_read
memory_map
opt_clean
setundef -zero -init

[match flm_cb_read]
# Only ports and registers are match points. rec_accepted_q, rec_snap_after_q, which a
# snapshot sets from it, and the record's valid, pending and mask registers stay unmatched,
# so that they are compared as one sequential block from their common start.
gold-nomatch /(?!.*_(i|o|ni|q)$).*/
gate-nomatch /(?!.*_(i|o|ni|q)$).*/
gold-nomatch rec_accepted_q
gate-nomatch rec_accepted_q
gold-nomatch rec_snap_after_q
gate-nomatch rec_snap_after_q
gold-nomatch rec_valid_q
gate-nomatch rec_valid_q
gold-nomatch replay_q
gate-nomatch replay_q
gold-nomatch mask_q
gate-nomatch mask_q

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
