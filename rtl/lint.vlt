`verilator_config

// outputs that a parent does not need are left open by name on purpose
lint_off -rule PINCONNECTEMPTY
