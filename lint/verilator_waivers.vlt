`verilator_config

// The shared package defines widths and types for units that are not built
// yet and for the testbench, so not every one is used in each build.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/cu_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/pkg/cu_pkg.sv"

// Field names such as "override" are ordinary SystemVerilog names; Verilator
// only warns that they match a C++ word, which its generated code escapes.
lint_off -rule SYMRSVDWORD
