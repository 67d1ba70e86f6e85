"""The system suite's step cases, in a module of their own so that CI runs them beside the lock case."""

import cocotb

from test_system import register_steps_case, servo_step_case


@cocotb.test()
async def test_servo_step_forward_keeps_pairs_under_line_rate(dut):
    await servo_step_case(dut, +1)


@cocotb.test()
async def test_servo_step_backward_keeps_pairs_under_line_rate(dut):
    await servo_step_case(dut, -1)


@cocotb.test()
async def test_register_steps_and_set_keep_pairs_under_line_rate(dut):
    await register_steps_case(dut)
