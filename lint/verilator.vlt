`verilator_config
// Waivers, each with its reason. Keep this list short; prefer fixing the code.
