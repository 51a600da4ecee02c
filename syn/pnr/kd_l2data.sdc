source $::env(KD_BUDGET_TCL)
