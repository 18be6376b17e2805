# Marettimo-PTP constraints of mto_tod

source $::env(MTO_ROOT)/syn/unit.sdc

# Clock
create_clock -name clk -period $clk_period [get_ports clk]

# Ports
mto_budget clk [mto_other_ports {}]
