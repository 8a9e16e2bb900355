`verilator_config
// Waivers apply to the whole design; each carries its reason.
