`verilator_config

// The shared package defines widths and types for units that are not built
// yet and for the testbench, so not every one is used in each build.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/cu_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/pkg/cu_pkg.sv"

// Field names such as "override" are ordinary SystemVerilog names; Verilator
// only warns that they match a C++ word, which its generated code escapes.
lint_off -rule SYMRSVDWORD

// The assertion macros sample rst_ni in their disable condition, and the lint
// counts that as a synchronous use of the asynchronous reset. Every module
// does this on purpose, so the rule is waived for rst_ni alone.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
