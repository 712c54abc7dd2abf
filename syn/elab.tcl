set top $::env(ELAB_TOP)
set flist $::env(ELAB_FLIST)

# READ AND ELABORATE
# Hierarchy is kept so that latches can be traced to their module. SYNTHESIS hides the assertions
# and selects the macro tiles of the RAM wrappers, whose macros are read as port views.
yosys read_slang --best-effort-hierarchy -D SYNTHESIS --top $top -f $flist
yosys hierarchy -check -top $top
yosys proc

# LATCHES
# The clock gate is a library cell here, so no latch is intended anywhere.
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr} %u %u %u

# LOOPS AND DRIVERS
# Flattening lets check follow loops and drivers across module boundaries.
yosys flatten
yosys check -assert
yosys stat
