`verilator_config

// The macro port declarations only stand in for the library cells, so nothing drives or reads them.
lint_off -rule UNDRIVEN -file "*syn/asap7_macro_ports.v"
lint_off -rule UNUSEDSIGNAL -file "*syn/asap7_macro_ports.v"
lint_off -rule DECLFILENAME -file "*syn/asap7_macro_ports.v"

// Every module includes the shared constant files whole, so most of their localparams go unused in
// any one module. A file pattern cannot single out included files, so the rule is off everywhere.
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used*"

// The single-die build has no links, so its tied-off link inputs and link settings have no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/die/bl2_die.v" -match "*lnk_rx_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/die/bl2_die.v" -match "*ras_replay_limit*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/die/bl2_die.v" -match "*ras_link_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/die/bl2_die.v" -match "*ras_to_link*"

// An output with no reader is left open in the instance, which is the house style for unused
// outputs, so empty pin connections are allowed.
lint_off -rule PINCONNECTEMPTY
