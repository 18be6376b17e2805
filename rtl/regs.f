rtl/mto_regs.v
rtl/mto_regs_check.v
rtl/mto_regs_cnt.v
rtl/mto_regs_decode.v
rtl/mto_regs_irq.v
rtl/mto_regs_pstep.v
