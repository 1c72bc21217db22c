# ============================================================================
# test_xcv_tables.py : exact and midpoint cases of the conversion case table
# ============================================================================

import cocotb

from xcvbench import run_conversions, start
from xcvstim import table_ops


@cocotb.test()
async def test_exact_cases(dut):
    """Exact and midpoint sources for every power-of-five index, in every
    attribute and with both signs."""
    await start(dut)
    ops = table_ops("xcv_exact.txt")
    await run_conversions(dut, ops, "xcv_exact.txt")
