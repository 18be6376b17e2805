rtl/mto_servo.v
