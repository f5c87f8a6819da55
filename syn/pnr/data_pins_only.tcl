# Recovery and removal are checked again from the resizer on, since every stage starts afresh.
set sta_recovery_removal_checks_enabled 0
