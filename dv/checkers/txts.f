dv/checkers/mto_txts_chk.sv
