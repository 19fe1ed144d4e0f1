`verilator_config

// kt_pkg also holds encodings that only the testbench and the register header
// read (RESP_EXOKAY, for one), so an unused package constant is expected there.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/kt_pkg.sv"
