`verilator_config

// Lint waivers of the RTL. Each one is a deliberate unused input, not a fault.

// APB byte address bits 1:0 are ignored, as the interface specification
// says, because every register is a 32-bit word.
lint_off -rule UNUSEDSIGNAL -file "*/olv_lpm_regs.v" -match "*'s_apb_paddr'[1:0]*"

// In a build without residency counters the inputs that only feed them are
// left unread, so that the instance is the same in every build.
lint_off -rule UNUSEDSIGNAL -file "*/olv_lpm_counters.v" -match "*'link_state'*"
lint_off -rule UNUSEDSIGNAL -file "*/olv_lpm_counters.v" -match "*'tx_width'*"
lint_off -rule UNUSEDSIGNAL -file "*/olv_lpm_counters.v" -match "*'tx_l0s_state'*"
lint_off -rule UNUSEDSIGNAL -file "*/olv_lpm_counters.v" -match "*'residency_clear'*"
