dv/checkers/mto_ddmtd_merge_chk.sv
dv/checkers/mto_ddmtd_phase_chk.sv
dv/checkers/mto_ddmtd_chk.sv
