// Lint waivers
//
// Every waiver has a comment above it that gives its reason.

`verilator_config
