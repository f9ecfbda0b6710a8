// Lint waivers

`verilator_config

// Index and tag functions take a whole PC or region and hash only the bits
// they name, so the other bits of their arguments are unused by design.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mbp_pkg.sv" -match "Bits of function variable are not used*"

// The assertion macros read rst_ni in disable iff, which Verilator counts as
// a synchronous use. No flop samples rst_ni as data.
lint_off -rule SYNCASYNCNET -file "*rtl/*.sv" -match "*'rst_ni'*"

// A macro word can be wider than the array word, and the extra read bits of
// the padded word are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mbp_ram_1r*.sv" -match "*'rdata_pad'*"

// The training drop net and the confidence and merge-point table write nets
// are read only by the reference model, which is bound into the top level in
// simulation.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mbp_top.sv" -match "*'train_drop'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mbp_top.sv" -match "*'conf_upd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mbp_top.sv" -match "*'mpt_change'*"
