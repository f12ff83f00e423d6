// Lint waivers for the whole build, one reason each
`verilator_config

// The macro simulation models are not shipped, and their write mask is tied
// high by the wrappers, so unused mask bits are expected there.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/lib/macros/*"
