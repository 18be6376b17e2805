dv/checkers/mto_rxts_chk.sv
