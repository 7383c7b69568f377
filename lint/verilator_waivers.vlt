// Verilator lint waivers for pundit-calc; each entry states its reason.
`verilator_config
