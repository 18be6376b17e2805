dv/checkers/mto_servo_chk.sv
