# Marettimo-PTP constraints of mto_exch

source $::env(MTO_ROOT)/syn/unit.sdc

# Clock
create_clock -name clk -period $clk_period [get_ports clk]

# Ports
set block_ports [mto_ports {rst}]
mto_block_budget clk $block_ports
mto_budget clk [mto_other_ports $block_ports]
