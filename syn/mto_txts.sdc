# Marettimo-PTP constraints of mto_txts

source $::env(MTO_ROOT)/syn/unit.sdc

# Clock
create_clock -name clk -period $clk_period [get_ports clk]

# Ports
set block_ports [mto_ports {rst s_tx_data* s_tx_ctrl* m_tx_data* m_tx_ctrl*}]
mto_block_budget clk $block_ports
mto_budget clk [mto_other_ports $block_ports]
