// =============================================================================
// verilator.vlt : lint waivers with reasons
// =============================================================================

`verilator_config
