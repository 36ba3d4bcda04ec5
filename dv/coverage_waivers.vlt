// Coverage exclusions

`verilator_config
