`verilator_config
// Lint waivers, each with its reason

// Package constants serve both builds; a smaller build leaves some unread
lint_off -rule UNUSEDPARAM -file "*/ank_pkg.sv"
