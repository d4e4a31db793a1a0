`verilator_config

// the package holds the constants of every build and unit, so some are unused in any one build
lint_off -rule UNUSEDPARAM -file "*rtl/anp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/qr/anp_qr_pkg.sv"

// bound checkers take the full port list of their unit and observe only part of it
lint_off -rule UNUSEDSIGNAL -file "*_chk.sv"
