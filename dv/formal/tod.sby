[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -f files.f --top fv_tod
prep -top fv_tod
memory_map
# Leave the slew share and the scaled move free, so the advance holds for any
# value of either. tod_slew bounds the share and make unit-tod checks the move.
prove: cutpoint w:dut.share w:dut.move_reg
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
