`verilator_config

// Count the design only, the covergroups and cover statements stay
coverage_off -file "dv/*"
