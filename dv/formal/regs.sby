[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -f files.f --top fv_regs
prep -top fv_regs

[files]
../../rtl/mto_defs.vh
../../rtl/mto_regmap.vh
../../rtl/mto_regs.v
../../rtl/mto_regs_check.v
../../rtl/mto_regs_cnt.v
../../rtl/mto_regs_decode.v
../../rtl/mto_regs_irq.v
../../rtl/mto_regs_pstep.v
fv_regs.sv

[file files.f]
+incdir+.
mto_regs.v
mto_regs_check.v
mto_regs_cnt.v
mto_regs_decode.v
mto_regs_irq.v
mto_regs_pstep.v
fv_regs.sv
