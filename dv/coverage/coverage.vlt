`verilator_config

// Top-level builds only. Testbench code and the bound checkers are not counted, so their
// coverage points would only lengthen the C++ build.
coverage_off -file "*/dv/*"
coverage_off -file "*_chk.sv"
