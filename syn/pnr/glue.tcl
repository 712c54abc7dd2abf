# Glue of a unit whose parts run on their own: the parts become black boxes, their pins become
# ports of the glue, and ports that reach no cell of the glue are dropped as plain wires.
set top $::env(PNR_GLUE_TOP)

# BLACK BOXES
# Elaboration names a module after its instance path, so both spellings are matched.
set boxes {}
set instances {}
foreach module $::env(PNR_BLACKBOXES) {
  yosys select -assert-min 1 "$top/t:$module" "$top/t:${module}\$*"
  lappend boxes $module "${module}\$*"
  lappend instances "$top/t:$module" "$top/t:${module}\$*"
}
yosys blackbox {*}$boxes
yosys hierarchy -top $top

# PORTS
yosys expose -evert -sep _ {*}$instances
yosys opt_clean
yosys select -set logic "$top/c:*" %x:*
yosys tee -q -o $::env(PNR_GLUE_WIRES) select -list "$top/x:*" @logic %d
yosys delete -port "$top/x:*" @logic %d
yosys opt_clean
