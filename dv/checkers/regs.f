dv/checkers/mto_regs_chk.sv
