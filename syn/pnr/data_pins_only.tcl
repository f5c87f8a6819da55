# The flow sources this inside a procedure, so the timer's variable is named in full. Recovery
# and removal are checked again from the resizer on, since every stage starts afresh.
set ::sta_recovery_removal_checks_enabled 0
