`verilator_config

// Lint waivers of the Olivares-MTL RTL. Each one gives its reason.
