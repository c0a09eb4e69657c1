`verilator_config
// Every waiver names its reason.
// The package holds constants and types for units of the whole block; a lint top that uses only
// some of them leaves the rest unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/vtm_pkg.sv"
// The QR engine's package also serves the rotation replay and the tests (direction record, shift
// sequences, formats); a lint top that uses only some of it leaves the rest unused.
lint_off -rule UNUSEDPARAM -file "*rtl/qr/vtm_qr_pkg.sv"
