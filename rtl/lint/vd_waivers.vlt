// =============================================================================
// vd_waivers.vlt : lint waivers, each with its reason
// =============================================================================

`verilator_config

// Package constants and types are shared by every unit and both builds, so a
// given unit or build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// Every assertion macro names the asynchronous reset in its disable iff, which
// this rule counts as a synchronous use. No flop of the design uses a reset
// synchronously.
lint_off -rule SYNCASYNCNET
