# ============================================================================
# test_top_perf.py : dependent interval and independent throughput
# ============================================================================

import cocotb

from rdq_tb.bench import open_bench
from rdq_tb.encodings import DEFS, FMT, FORMAT_NAMES, OP, OPCODE_NAMES, RM
from rdq_tb.operands import B128, D64, D128, binary_one, decimal_finite
from rdq_tb.program import Instr, arith, move_in

PIPE_LATENCY = DEFS["RDQ_LAT_PIPE"]
CHAIN = 24


def spacing(cycles):
    gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
    return gaps


async def chain(bench, program, label):
    """Run a chain and return the IS and report spacings after the first
    operation of the chain."""
    await bench.drain()
    is_start = len(bench.is_cycles)
    report_start = len(bench.report_cycles)
    stall_start = bench.latency.stall_cycles
    await bench.run(program)
    is_gaps = spacing(bench.is_cycles[is_start:])
    report_gaps = spacing(bench.report_cycles[report_start:])
    stalls = bench.latency.stall_cycles - stall_start
    is_steady = sorted(set(is_gaps))
    report_steady = sorted(set(report_gaps))
    bench.log.info(f"INTERVAL dependent {label} is={'/'.join(map(str, is_steady))} "
                   f"retire={'/'.join(map(str, report_steady))} n={len(program)} "
                   f"stall_struct={stalls}")
    return is_steady, report_steady, stalls


@cocotb.test()
async def test_dependent_chain_interval(dut):
    """Chains of dependent operations without structural stalls: each
    operation issues exactly the pipeline latency after its producer, and
    reports leave the retire port at the same spacing."""
    bench = await open_bench(dut, "test_dependent_chain_interval", gap=0.0, ready=1.0)
    setup = []
    setup += move_in(1, decimal_finite(D64, 0, 3, -1))
    setup += move_in(2, decimal_finite(D128, 0, 7, -2))
    setup += move_in(3, binary_one(B128))
    setup += move_in(10, decimal_finite(D64, 0, 1, 0))
    setup += move_in(11, decimal_finite(D128, 0, 1, 0))
    setup += move_in(12, binary_one(B128))
    await bench.run(setup)

    failures = []
    for opcode in (OP.ADD, OP.SUB):
        for fmt, source, acc in ((FMT.D64, 1, 10), (FMT.D128, 2, 11), (FMT.B128, 3, 12)):
            program = [arith(opcode, fmt, RM.RNE, acc, source, acc, note="chain")
                       for _ in range(CHAIN)]
            label = f"op={OPCODE_NAMES[opcode]} fmt={FORMAT_NAMES[fmt]}"
            is_steady, report_steady, stalls = await chain(bench, program, label)
            if is_steady != [PIPE_LATENCY] or report_steady != [PIPE_LATENCY] or stalls:
                failures.append(label)

    program = []
    for index in range(CHAIN):
        opcode = OP.MVHL if index % 2 == 0 else OP.MVHH
        program.append(Instr(opcode, src0=20, dst=20, host=index * 0x1111, note="half chain"))
    is_steady, report_steady, stalls = await chain(bench, program, "op=MVHL/MVHH")
    if is_steady != [PIPE_LATENCY] or report_steady != [PIPE_LATENCY] or stalls:
        failures.append("half moves")

    await bench.finish()
    assert not failures, f"dependent interval is not {PIPE_LATENCY} for {failures}"


@cocotb.test()
async def test_independent_throughput(dut):
    """Independent additions in every format, offered every cycle with
    retire_ready high, are accepted at one per cycle."""
    bench = await open_bench(dut, "test_independent_throughput", gap=0.0, ready=1.0)
    setup = []
    for reg in range(8):
        setup += move_in(reg, decimal_finite(D128, 0, 12345 + reg, -reg))
    await bench.run(setup)

    formats = (FMT.D64, FMT.D128, FMT.B128)
    count = 600
    program = [arith(OP.ADD if index % 3 else OP.SUB, formats[index % 3], index % 5,
                     index % 8, (index + 3) % 8, 8 + index % 24) for index in range(count)]
    start = len(bench.accept_cycles)
    stall_start = bench.latency.stall_cycles
    await bench.run(program)
    cycles = bench.accept_cycles[start:]
    rate = (len(cycles) - 1) / (cycles[-1] - cycles[0])
    stalls = bench.latency.stall_cycles - stall_start
    bench.log.info(f"THROUGHPUT independent={rate:.2f} ops/cycle n={len(cycles)} "
                   f"stall_struct={stalls}")
    await bench.finish()
    assert len(cycles) == count
    assert cycles[-1] - cycles[0] == count - 1, \
        f"{count} operations took {cycles[-1] - cycles[0] + 1} cycles to accept"
