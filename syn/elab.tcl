set top $::env(ELAB_TOP)
set flist $::env(ELAB_FLIST)

# READ AND ELABORATE
# Hierarchy is kept so that latches can be traced to their module. SYNTHESIS hides the assertions.
yosys read_slang --best-effort-hierarchy -D SYNTHESIS --top $top -f $flist
yosys hierarchy -check -top $top
yosys proc

# LATCHES
# The clock-gating cell model holds the only intended latch.
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr} %u %u %u \
  bt_icg_cell/* {bt_icg_cell$*/*} %u %d

# LOOPS AND DRIVERS
# Flattening lets check follow loops and drivers across module boundaries.
yosys flatten
yosys check -assert
yosys stat
