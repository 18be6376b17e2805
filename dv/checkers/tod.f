dv/checkers/mto_tod_chk.sv
