`verilator_config

// The checker ports feed only the range assertion, which exists only for depths that are not a power of two.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lib/bt_ram_addr_checker.sv"

// The shared package holds the widths of every unit, and each unit uses a part.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bt_pkg.sv"

// Address helpers in the shared package take the whole address and return one field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/bt_pkg.sv" -match "Bits of function variable are not used: 'addr'*"


// The MRAM model's test controls start cleared and are then changed by the model and the
// testbenches; they are simulation state, not design state.
lint_off -rule PROCASSINIT -file "*dv/models/bt_mram_inject_pkg.sv"

// Units linted alone through a flat wrapper do not use the MRAM model's injection controls.
lint_off -rule UNUSEDSIGNAL -file "*dv/models/bt_mram_inject_pkg.sv"

// The bank and three of its submodules each define their own set helpers. Verilator inlines the
// submodules into the one bank module that bt_l2 instantiates four times, and then reports the
// helpers as hidden by each other.
lint_off -rule VARHIDDEN -file "*rtl/bank/bt_bank_*.sv" -match "*set_of'"
