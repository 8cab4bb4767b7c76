`verilator_config

// Linted alone, the unit has no core or bus on the other side of its interfaces.
lint_off -rule UNDRIVEN -file "*rtl/pkg/nd_fetch_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nd_fetch_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/pkg/nd_tcm_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/nd_tcm_if.sv"
