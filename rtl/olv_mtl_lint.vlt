`verilator_config

// Lint waivers of the Olivares-MTL RTL. Each one gives its reason.

// The receive unit's format checks read only the header fields that they
// check, so the line address bits of each slot's copy are never used.
lint_off -rule UNUSEDSIGNAL -file "*/olv_mtl_rx.v" -match "*function variable*'header'*"
