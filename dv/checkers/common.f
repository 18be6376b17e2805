dv/checkers/mto_common_chk.sv
