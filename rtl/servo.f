rtl/mto_servo_mul.v
rtl/mto_servo_add.v
rtl/mto_servo_ref.v
rtl/mto_servo_lock.v
rtl/mto_servo.v
