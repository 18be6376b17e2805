[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
read_slang -f files.f --top fv_tod -G CHECK=2
prep -top fv_tod
memory_map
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
