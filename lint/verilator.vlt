`verilator_config
// Every waiver names its reason.
// The package holds constants and types for units of the whole block; a lint top that uses only
// some of them leaves the rest unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/vtm_pkg.sv"
// The QR engine's package also serves the rotation replay and the tests (direction record, shift
// sequences, formats); a lint top that uses only some of it leaves the rest unused.
lint_off -rule UNUSEDPARAM -file "*rtl/qr/vtm_qr_pkg.sv"
// The lint reports four of the rotation replay's package constants unused although the
// replay's submodules read them (beat indices in comparisons, the unity CSD constant in a
// localparam of vtm_rep_rot2d and vtm_rep_rotre); the waiver covers this package only.
lint_off -rule UNUSEDPARAM -file "*rtl/replay/vtm_rep_pkg.sv"
