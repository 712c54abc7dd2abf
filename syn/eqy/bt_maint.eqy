# Run from a folder in which gold/ is the tree and gate/ holds the mutated copy of rtl/.
[gold]
read_slang -D SYNTHESIS --top bt_maint_flat gold/rtl/pkg/bt_pkg.sv gold/rtl/if/bt_maint_if.sv gold/rtl/maint/bt_maint.sv gold/syn/eqy/bt_maint_flat.sv
prep -flatten -top bt_maint_flat
rename -hide w:* i:* %d o:* %d

[gate]
read_slang -D SYNTHESIS --top bt_maint_flat gold/rtl/pkg/bt_pkg.sv gold/rtl/if/bt_maint_if.sv gate/rtl/maint/bt_maint.sv gold/syn/eqy/bt_maint_flat.sv
prep -flatten -top bt_maint_flat
rename -hide w:* i:* %d o:* %d

# Only the ports are matched, so the whole state of both copies sits in one partition and
# the proof runs from the reset in the first cycle.
[partition *]
merge *

# abc pdr proves the miter for every reachable state and takes no depth. An undecided or
# timed-out run is not a pass.
[strategy pdr]
use sby
engine abc pdr
