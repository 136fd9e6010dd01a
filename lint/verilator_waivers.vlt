`verilator_config

// The shared package defines widths and types for units that are not built
// yet and for the testbench, so not every one is used in each build.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/cu_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/pkg/cu_pkg.sv"
