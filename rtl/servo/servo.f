rtl/servo/lh_servo_pkg.sv
rtl/servo/lh_servo_dp_pkg.sv
rtl/servo/lh_servo_mul.sv
rtl/servo/lh_servo_operands.sv
rtl/servo/lh_servo_seq.sv
rtl/servo/lh_servo_core.sv
rtl/servo/lh_servo.sv
