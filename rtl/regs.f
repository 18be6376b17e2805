rtl/mto_regs.v
