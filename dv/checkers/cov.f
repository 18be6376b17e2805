dv/checkers/mto_parser_cov.sv
dv/checkers/mto_servo_cov.sv
dv/checkers/mto_regs_cov.sv
dv/checkers/mto_fifo_cov.sv
dv/checkers/mto_exch_cov.sv
dv/checkers/mto_ddmtd_cov.sv
dv/checkers/mto_stamp_cov.sv
