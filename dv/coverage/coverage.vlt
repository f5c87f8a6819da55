`verilator_config

// Testbench code and the bound checkers are not counted, so they carry no coverage points.
// The points would only lengthen the C++ build of the top-level testbench.
coverage_off -file "*/dv/*"
coverage_off -file "*_chk.sv"
