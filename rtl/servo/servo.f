rtl/servo/lh_servo_pkg.sv
rtl/servo/lh_servo_mul.sv
rtl/servo/lh_servo_core.sv
rtl/servo/lh_servo.sv
