# M40: the reset value of hold_run_r is never seen, because every read of it is qualified by running_r, which resets low and is set only in the cycle that loads hold_run_r
[gold]
read_slang --keep-hierarchy -D SYNTHESIS --top lh_servo gold/rtl/pkg/lh_pkg.sv gold/rtl/servo/lh_servo_pkg.sv gold/rtl/servo/lh_servo_dp_pkg.sv gold/rtl/servo/lh_servo_mul.sv gold/rtl/servo/lh_servo_operands.sv gold/rtl/servo/lh_servo_seq.sv gold/rtl/servo/lh_servo_core.sv gold/rtl/servo/lh_servo.sv
blackbox lh_servo_mul* lh_servo_operands*
prep -flatten -top lh_servo
memory_map
async2sync

[gate]
read_slang --keep-hierarchy -D SYNTHESIS --top lh_servo gate/rtl/pkg/lh_pkg.sv gate/rtl/servo/lh_servo_pkg.sv gate/rtl/servo/lh_servo_dp_pkg.sv gate/rtl/servo/lh_servo_mul.sv gate/rtl/servo/lh_servo_operands.sv gate/rtl/servo/lh_servo_seq.sv gate/rtl/servo/lh_servo_core.sv gate/rtl/servo/lh_servo.sv
blackbox lh_servo_mul* lh_servo_operands*
prep -flatten -top lh_servo
memory_map
async2sync

[match *]
gold-nomatch *hold_run_r
gold-nomatch *hold_run
gold-nomatch *running_r
gold-nomatch *running
gold-nomatch *commit_due
gold-nomatch *commit

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
