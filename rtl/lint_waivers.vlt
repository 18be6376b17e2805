`verilator_config

// APB4 protection attributes carry no meaning for this register file
lint_off -rule UNUSEDSIGNAL -file "*/mto_top.v" -match "*s_apb_pprot*"

// TX_CTRL has eight port bits whatever NUM_PORTS is
lint_off -rule UNUSEDSIGNAL -file "*/mto_top.v" -match "*cfg_one_step_*"
