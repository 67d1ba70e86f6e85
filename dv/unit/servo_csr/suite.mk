SUITES += servo_csr
servo_csr_DIR     := dv/unit/servo_csr
servo_csr_TOP     := tb_lh_csr_servo
servo_csr_FILES   := rtl/pkg/lh_pkg.sv rtl/csr/lh_csr_pkg.sv rtl/servo/lh_servo_pkg.sv rtl/csr/lh_csr_servo.sv dv/unit/servo_csr/tb_lh_csr_servo.sv
servo_csr_MODULES := test_lh_csr_servo
servo_csr_DUT     := lh_csr_servo
servo_csr_SEEDS   := 1 2
