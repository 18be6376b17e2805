[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 14
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -f files.f --top fv_tod -G CHECK_DELAY=1
prep -top fv_tod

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
