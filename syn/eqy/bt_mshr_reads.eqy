# Run from a folder in which gold/ is the tree and gate/ holds the mutated copy of rtl/.
# Only the memory read outputs are kept, so this configuration can show that a row is not
# equivalent but never that it is.
[gold]
read_slang -D SYNTHESIS --top bt_mshr_flat gold/rtl/pkg/bt_pkg.sv gold/rtl/if/bt_mem_if.sv gold/rtl/bank/bt_bank_pkg.sv gold/rtl/bank/bt_mshr.sv gold/syn/eqy/bt_mshr_flat.sv
prep -flatten -top bt_mshr_flat
delete -port o:wr_* o:entry o:buffer o:evict_* o:await_* o:next_write_seq o:write_done_count o:mshr_freed
opt_clean
rename -hide w:* i:* %d o:* %d

[gate]
read_slang -D SYNTHESIS --top bt_mshr_flat gold/rtl/pkg/bt_pkg.sv gold/rtl/if/bt_mem_if.sv gold/rtl/bank/bt_bank_pkg.sv gate/rtl/bank/bt_mshr.sv gold/syn/eqy/bt_mshr_flat.sv
prep -flatten -top bt_mshr_flat
delete -port o:wr_* o:entry o:buffer o:evict_* o:await_* o:next_write_seq o:write_done_count o:mshr_freed
opt_clean
rename -hide w:* i:* %d o:* %d

[partition *]
merge *

# abc pdr proves the miter for every reachable state and takes no depth. An undecided or
# timed-out run is not a pass.
[strategy pdr]
use sby
engine abc pdr
timeout 1200
