`verilator_config
// Waivers for verilator -Wall. Each names its reason.

// rst_ni is the asynchronous reset of every flop and also disables the
// concurrent assertions (disable iff), which reads it as a synchronous input.
lint_off -rule SYNCASYNCNET -file "*rtl/bk_*.sv" -match "*rst_ni*"

// The synchronized reset is the asynchronous reset of the whole block and is
// also read by disable iff in the assertions.
lint_off -rule SYNCASYNCNET -file "*rtl/bk_rst_sync.sv" -match "*sync_q*"

// Linting bk_router alone leaves the package constants of the mesh top and
// the root unused.
lint_off -rule UNUSEDPARAM -file "*rtl/bk_pkg.sv"

// Linting one build of the AXI top leaves constants of the interface package
// unused (register offsets read by software only, limits of other builds).
lint_off -rule UNUSEDPARAM -file "*rtl/bk_axi_pkg.sv"

// head_tag takes a whole mesh header and reads only its tag fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bk_axi_pkg.sv" -match "*'head'*"
