`verilator_config

// The models keep their state in variables updated with blocking assignments inside
// clocked processes, which is intended in testbench code.
lint_off -rule BLKSEQ -file "*dv/tb/*"
lint_off -rule PROCASSINIT -file "*dv/tb/*"
lint_off -rule SYNCASYNCNET -file "*dv/tb/*"

// The shared constant headers define more than any one testbench file uses, and the
// models keep the full set of AXI response codes and their size parameters.
lint_off -rule UNUSEDPARAM -file "*.vh"
lint_off -rule UNUSEDPARAM -file "*dv/tb/*"

// Testbench arithmetic mixes int counters with narrow port fields, and the widening
// is the intended reading.
lint_off -rule WIDTHEXPAND -file "*dv/*"

// The link transmit ports and the interrupt outputs are not checked by the single-die
// tests, and some task outputs are taken only to complete a call.
lint_off -rule UNUSEDSIGNAL -file "*dv/*"

// The reference model file holds one package and the class of its line records, and the
// remote-die package likewise holds the class of a die's line model.
lint_off -rule DECLFILENAME -file "*dv/tb/bl2_ref_model.sv"
lint_off -rule DECLFILENAME -file "*dv/tb/bl2_rdie_pkg.sv"
