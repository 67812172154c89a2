`verilator_config

// one waiver a rule, each with its reason on the line above
