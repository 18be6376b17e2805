dv/checkers/mto_exch_chk.sv
