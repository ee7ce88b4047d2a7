`verilator_config

// A unit linted alone has open interface ports, whose signals the other units drive and read
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/*.sv"
