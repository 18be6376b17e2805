`verilator_config

// APB4 protection attributes carry no meaning for this register file
lint_off -rule UNUSEDSIGNAL -file "*/mto_top.v" -match "*s_apb_pprot*"

// TX_CTRL has eight port bits whatever NUM_PORTS is
lint_off -rule UNUSEDSIGNAL -file "*/mto_top.v" -match "*cfg_one_step_*"

// The TOD's slew remainder and the candidate offset pulse are observed only
// by the checkers and testbenches. The registers count candidate offsets from CXCNT.
lint_off -rule UNUSEDSIGNAL -file "*/mto_top.v" -match "*slew_rem*"
lint_off -rule UNUSEDSIGNAL -file "*/mto_top.v" -match "*cand_ofs_valid*"
