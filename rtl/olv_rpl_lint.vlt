`verilator_config

// Lint waivers of the Olivares-RPL RTL. Each one gives its reason.
