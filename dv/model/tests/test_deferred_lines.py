# =============================================================================
# test_deferred_lines.py : the scoreboard's commit counts behind a deferred error
# =============================================================================
import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "tb"))

from rdq_model import Deferred, Model, defs  # noqa: E402
from rdq_model.decfmt import DEC64, DEC128, from_decimal  # noqa: E402
from rdq_tb.agents import SeenReport  # noqa: E402
from rdq_tb.checkers import Scoreboard  # noqa: E402
from rdq_tb.program import Instr, arith, move_in  # noqa: E402

from decimal import Decimal  # noqa: E402

D64, D128 = defs.FMT_D64, defs.FMT_D128
QUOTIENT = 10


class Run:
    """A scoreboard fed by hand, with the reports it predicts kept by tag."""

    def __init__(self):
        self.errors = []
        self.board = Scoreboard(Model(), self.errors.append)
        self.board.model.reset()
        self.tag = 0
        self.predicted = {}

    def accept(self, instr):
        op, report = self.board.accept(instr, self.tag, 0)
        if report is not None:
            self.predicted[self.tag] = report
        self.tag += 1
        return report

    def see(self, tag, **changes):
        report = self.predicted[tag]
        fields = dict(tag=report.tag, flags=report.flags, trap=int(report.trap),
                      cause=report.cause, host=report.host)
        fields.update(changes)
        return self.board.observe(SeenReport(**fields), 0)


def prepared():
    run = Run()
    program = (move_in(1, from_decimal(DEC128, Decimal("1E25")))
               + move_in(2, from_decimal(DEC128, Decimal("7")))
               + move_in(3, from_decimal(DEC64, Decimal("1"))))
    for instr in program:
        run.accept(instr)
    for tag in range(len(program)):
        run.see(tag)
    return run


def divide_and_younger(run, count, rewrite=None):
    failing = arith(defs.OP_DIV, D128, defs.RM_RNE, 1, 2, QUOTIENT)
    failing.error = Deferred()
    first = run.tag
    run.accept(failing)
    younger = []
    for index in range(count):
        dst = rewrite if index == 1 and rewrite is not None else 16 + index
        instr = arith(defs.OP_ADD, D64, defs.RM_RNE, 3, 3, dst)
        run.accept(instr)
        younger.append(instr)
    return first, younger


@pytest.mark.parametrize("committed", [0, 1, 3, 4])
def test_every_prefix_is_accepted(committed):
    run = prepared()
    first, _ = divide_and_younger(run, 4)
    assert len(run.board.lines) == 5
    run.see(first)
    for tag in range(first + 1, first + 1 + committed):
        run.see(tag)
    run.board.trap_ack()
    after = run.accept(Instr(defs.OP_MVRL, src0=16, note="after the acknowledge"))
    two = from_decimal(DEC64, Decimal("2"))
    run.see(run.tag - 1, host=two if committed >= 1 else 0)
    assert not run.errors
    assert len(run.board.lines) == 1
    model = run.board.model
    assert model.bad[QUOTIENT] == 0b1111
    wrote = model.regs[16] != 0
    assert wrote == (committed >= 1) and after is not None


def test_younger_writer_line_keeps_the_register():
    run = prepared()
    first, younger = divide_and_younger(run, 3, rewrite=QUOTIENT)
    run.see(first)
    run.see(first + 1)
    run.see(first + 2)
    run.board.trap_ack()
    run.accept(Instr(defs.OP_MVRL, src0=3))
    run.see(run.tag - 1)
    assert not run.errors
    assert run.board.model.bad[QUOTIENT] == 0
    assert run.board.model.regs[QUOTIENT] == from_decimal(DEC64, Decimal("2"))


def test_report_out_of_order_fails():
    run = prepared()
    first, _ = divide_and_younger(run, 3)
    run.see(first)
    run.see(first + 2)
    assert run.errors and "mismatch" in run.errors[0]


def test_false_alarm_is_named():
    run = prepared()
    run.accept(arith(defs.OP_ADD, D64, defs.RM_RNE, 3, 3, 20))
    run.see(run.tag - 1, trap=1, cause=defs.CAUSE_PAR, host=1)
    assert run.errors and "false alarm" in run.errors[0]


def test_store_requests_choose_the_line():
    run = prepared()
    failing = Instr(defs.OP_ST, D128, src0=1, host=0x100)
    failing.error = Deferred()
    run.accept(failing)
    run.accept(Instr(defs.OP_ST, D64, src0=3, host=0x200))
    assert len(run.board.lines) == 2
    assert run.board.observe_store(0x200, 8, from_decimal(DEC64, Decimal("1"))) is None
    assert len(run.board.lines) == 1
    assert run.board.observe_store(0x100, 16, 0) is not None


def test_unreported_commit_fails():
    """A younger operation that wrote its register without its report is
    caught by the first later read of that register."""
    run = prepared()
    first, _ = divide_and_younger(run, 2)
    run.see(first)
    run.board.trap_ack()
    run.accept(Instr(defs.OP_MVRL, src0=16))
    run.see(run.tag - 1, host=from_decimal(DEC64, Decimal("2")))
    assert run.errors and "mismatch" in run.errors[0]


def test_reader_of_the_quotient_ends_the_counts():
    run = prepared()
    first, _ = divide_and_younger(run, 2)
    assert run.accept(Instr(defs.OP_MVRL, src0=QUOTIENT)) is None
    assert run.accept(arith(defs.OP_ADD, D64, defs.RM_RNE, 3, 3, 21)) is None
    assert len(run.board.lines) == 3
    assert all(line.model.window is None for line in run.board.lines)
