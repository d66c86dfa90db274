# ============================================================================
# test_aud_rcp_recip.py  Exhaustive test of the reciprocal pipeline
# ============================================================================

import time
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

CLOCK_NS = 2
RATE_CODES = 1 << 16
MANT_BITS = 24
EXP_BITS = 5
BOUND = Fraction(1, 1 << 22)


def split_recip(word):
    """recip_t is {exp, mant} with the mantissa in the low 24 bits."""
    return word & ((1 << MANT_BITS) - 1), (word >> MANT_BITS) & ((1 << EXP_BITS) - 1)


def relative_error(code, mant, exp):
    return abs(Fraction(mant * code, 1 << (exp + MANT_BITS - 1)) - 1)


# Simulated-time watchdog of every test, four times its longest run
WATCHDOG_US = 600


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def every_code(dut):
    """Every nonzero code, one per cycle, checked against exact fractions."""
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    dut.i_rst_n.value = 0
    dut.i_valid.value = 0
    dut.i_code.value = 0
    dut.i_user.value = 0
    await ClockCycles(dut.i_clk, 3)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    results = {}
    started = time.monotonic()
    code = 1
    while len(results) < RATE_CODES - 1:
        if code < RATE_CODES:
            dut.i_valid.value = 1
            dut.i_code.value = code
            dut.i_user.value = code
            code += 1
        else:
            dut.i_valid.value = 0
        await FallingEdge(dut.i_clk)
        if dut.o_valid.value:
            user = int(dut.o_user.value)
            assert user not in results, f"code {user} answered twice"
            results[user] = split_recip(int(dut.o_recip.value))
    elapsed = time.monotonic() - started

    worst = Fraction(0)
    worst_code = None
    for code, (mant, exp) in results.items():
        assert (1 << (MANT_BITS - 1)) <= mant < (1 << MANT_BITS), f"code {code}: mant {mant:#x}"
        error = relative_error(code, mant, exp)
        if error > worst:
            worst, worst_code = error, code

    dut._log.info("codes checked: %d in %.1f s of simulation", len(results), elapsed)
    dut._log.info("worst relative error %.4f x 2^-22 at code %d", float(worst / BOUND), worst_code)
    assert worst <= BOUND, f"code {worst_code}: error {float(worst / BOUND):.4f} x 2^-22"
