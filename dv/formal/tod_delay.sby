[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 17
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -f files.f --top fv_tod -G CHECK=1
prep -top fv_tod
memory_map
# Leave the leading TOD free, because the delay line must pass any value
prove: cutpoint w:dut.frac_reg w:dut.ns_reg w:dut.sec_reg w:dut.lead_gen_reg w:dut.lead_jump_reg
opt_clean

[files]
../../rtl/mto_defs.vh
../../rtl/mto_tod.v
../../rtl/mto_tod_slew.v
../../rtl/mto_tod_pulse.v
fv_tod.sv

[file files.f]
+incdir+.
mto_tod_pulse.v
mto_tod_slew.v
mto_tod.v
fv_tod.sv
