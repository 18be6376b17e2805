# Flop bits per unit from a coarse Yosys synthesis of the default build

yosys -import

set out_file $::env(UNIT_FLOPS_OUT)
set num_ports 4
set units {}
foreach unit {regs tod servo exch ddmtd} {
  lappend units "mto_${unit}\$mto_top.u_${unit}"
}
for {set p 0} {$p < $num_ports} {incr p} {
  lappend units "mto_rxts\$mto_top.g_port\[$p\].u_rxts" "mto_txts\$mto_top.g_port\[$p\].u_txts"
}

# Read the default build with the units as hierarchy
read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_64x64.lib
read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions -f rtl/mto.f --top mto_top \
  -G NUM_PORTS=$num_ports -G DDMTD_LOG2N=14 -G TS_FIFO_DEPTH=16
hierarchy -check -top mto_top
foreach unit $units {
  select -module $unit
  setattr -mod -set keep_hierarchy 1
  select -clear
}

# Map memories to flops and drop flops that nothing reads
yosys proc
flatten
opt -fast
memory
opt
tee -q -o $out_file stat -width
