SUITES += servo
servo_DIR     := dv/unit/servo
servo_TOP     := tb_lh_servo
servo_FILES   := rtl/pkg/lh_pkg.sv rtl/servo/servo.f dv/unit/servo/tb_lh_servo.sv
servo_MODULES := test_lh_servo test_lh_servo_bounds test_lh_servo_p2p test_lh_servo_range
servo_DUT     := lh_servo
servo_SEEDS   := 1 2
