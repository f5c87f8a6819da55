`verilator_config

// Bound checkers read every reset net in disable iff, which this rule takes for synchronous use.
// The synthesis view is linted without the checkers and keeps the rule.
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async*"
