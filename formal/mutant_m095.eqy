# Run by scripts/mutants.py (prove M095, or make mutants), which applies row M095 of the
# mutant table to the gate copy. Both copies start from the same register values and take
# reset at any cycle.
[options]
splitnets off

[gold]
read_slang -D SYNTHESIS --top flm_can_tracker gold/rtl/flm_pkg.sv gold/rtl/flm_can_tracker.sv
prep -top flm_can_tracker
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -D SYNTHESIS --top flm_can_tracker gate/rtl/flm_pkg.sv gate/rtl/flm_can_tracker.sv
prep -top flm_can_tracker
memory_map
opt_clean
setundef -zero -init

[match flm_can_tracker]
# Only ports and registers are match points. previous_q and in_frame_q stay unmatched, so
# that the two copies of each are compared sequentially from their common start.
gold-nomatch /(?!.*_(i|o|ni|q)$).*/
gate-nomatch /(?!.*_(i|o|ni|q)$).*/
gold-nomatch previous_q
gate-nomatch previous_q
gold-nomatch in_frame_q
gate-nomatch in_frame_q

[partition flm_can_tracker]
# in_frame_o is in_frame_q under its port name. Without this its consumers would take it
# as a free input, and the previous bit would be compared outside a frame.
sticky in_frame_o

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
