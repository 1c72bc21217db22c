# =============================================================================
# test_errors.py : parity, residue check and deferred error rules in the model
# =============================================================================
from decimal import Decimal

import pytest

from rdq_model import Deferred, Model, Op, Report, Spoil, Trap, check_error, defs, parity_error
from rdq_model.decfmt import DEC64, DEC128, from_decimal
from rdq_model.errors import ALL_WORDS

NX, NV = defs.NX, defs.NV
D32, D64, D128, B128 = defs.FMT_D32, defs.FMT_D64, defs.FMT_D128, defs.FMT_B128
PAR, CHK = defs.CAUSE_PAR, defs.CAUSE_CHK
S0, S1, S2, ENTRY = 1, 2, 4, 8
DDIV, BDIV, STORE = 1 << defs.CHK_DDIV, 1 << defs.CHK_BDIV, 1 << defs.CHK_STORE
ONE_D64 = from_decimal(DEC64, Decimal("1"))
THREE_D128 = from_decimal(DEC128, Decimal("3"))
SEVEN_D128 = from_decimal(DEC128, Decimal("7"))


def load_register(model, register, value):
    model.issue(Op(defs.OP_MVHL, dst=register, host=value & ((1 << 64) - 1)))
    model.issue(Op(defs.OP_MVHH, dst=register, host=value >> 64))


def op(opcode, fmt=D64, src0=1, src1=2, src2=0, dst=3, tag=0, host=0):
    return Op(opcode, fmt, defs.RM_RNE, src0, src1, src2, dst, tag, host)


def error_report(tag, cause, mask):
    return Report(tag, 0, 1, cause, mask)


@pytest.fixture
def model():
    model = Model()
    for register in (1, 2, 4):
        load_register(model, register, ONE_D64)
    load_register(model, 5, THREE_D128)
    load_register(model, 6, SEVEN_D128)
    return model


# -----------------------------------------------------------------------------
# Register parity
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("place,fields", [(S0, {"src0": 7}), (S1, {"src1": 7}),
                                          (S2, {"src2": 7})])
@pytest.mark.parametrize("fmt,word", [(D64, 1), (D128, 3), (B128, 2)])
def test_bad_word_traps_in_its_place(model, place, fields, fmt, word):
    load_register(model, 7, ONE_D64)
    model.flip_data(7, 32 * word + 5)
    sources = {"src0": 1, "src1": 2, "src2": 4, **fields}
    report = model.issue(Op(defs.OP_FMA, fmt, 0, sources["src0"], sources["src1"],
                            sources["src2"], 9, tag=3))
    assert report == error_report(3, PAR, place)
    assert model.regs[9] == 0 and model.trap_pending


@pytest.mark.parametrize("fmt", [D64, D128, B128])
def test_parity_bit_flip_traps_like_a_data_flip(model, fmt):
    model.flip_parity(2, 0)
    assert model.issue(op(defs.OP_ADD, fmt, tag=4)) == error_report(4, PAR, S1)


def test_words_not_read_do_not_trap(model):
    model.flip_data(1, 40)
    cvtw = Op(defs.OP_CVTW, D32, 0, 1, 0, 0, 3)
    assert model.issue(cvtw).trap == 0
    assert model.issue(Op(defs.OP_MVRH, src0=1)).trap == 0
    model.flip_data(2, 100)
    assert model.issue(op(defs.OP_ADD, D64, src0=4, dst=8)).trap == 0
    assert model.issue(Op(defs.OP_MVRL, src0=1)) == error_report(0, PAR, S0)


def test_half_moves_read_the_half_they_keep(model):
    model.flip_data(4, 3)
    assert model.issue(Op(defs.OP_MVHL, dst=4, host=0x55)).trap == 0
    assert model.bad[4] == 0 and model.regs[4] == 0x55

    model.flip_data(4, 3)
    assert model.issue(Op(defs.OP_MVHH, dst=4, host=0x66)) == error_report(0, PAR, S0)


def test_two_flips_in_one_word_cancel(model):
    model.flip_data(1, 3)
    model.flip_parity(1, 0)
    assert model.issue(op(defs.OP_ADD)).trap == 0


def test_parity_wins_over_enabled_flags_and_checks(model):
    model.issue(Op(defs.OP_WRCR, host=NX | NV))
    load_register(model, 7, from_decimal(DEC64, Decimal("3")))
    model.flip_parity(7, 0)
    divide = Op(defs.OP_DIV, D64, 0, 1, 7, 0, 3, tag=9)
    assert model.issue(divide, error=check_error(defs.CHK_DDIV)) == error_report(9, PAR, S1)
    model.trap_ack()
    assert model.issue(divide, error=parity_error(defs.PSRC_S0)) == \
        error_report(9, PAR, S0 | S1)


def test_error_trap_discards_and_keeps_state(model):
    model.flip_parity(1, 1)
    sticky = model.cr
    assert model.issue(op(defs.OP_ADD, tag=1)).cause == PAR
    assert model.issue(op(defs.OP_ADD, src0=2, dst=8, tag=2)) is None
    assert model.regs[3] == 0 and model.regs[8] == 0 and model.cr == sticky
    model.trap_ack()
    assert model.issue(op(defs.OP_ADD, src0=2, dst=8, tag=3)).trap == 0


def test_whole_write_repairs(model):
    model.flip_data(1, 0)
    model.mem.update({0x100 + index: index for index in range(16)})
    assert model.issue(Op(defs.OP_LD, D128, dst=1, host=0x100)).trap == 0
    assert model.bad[1] == 0
    model.flip_data(2, 64)
    assert model.issue(Op(defs.OP_ABS, D64, 0, 4, 0, 0, 2)).trap == 0
    assert model.issue(op(defs.OP_ADD, D128)).trap == 0


def test_reset_clears_errors(model):
    model.flip_data(1, 0)
    model.issue(Op(defs.OP_DIV, D128, 0, 5, 6, 0, 3), error=Deferred())
    model.reset()
    assert model.bad == [0] * 32 and model.window is None and not model.trap_pending
    assert model.issue(Op(defs.OP_MVRL, src0=1)) == Report(0, 0, 0, 0, 0)


# -----------------------------------------------------------------------------
# Completion buffer
# -----------------------------------------------------------------------------
def test_spoiled_result_commits_and_poisons(model):
    report = model.issue(op(defs.OP_ADD, tag=1), error=Spoil(data_bits=(33,)))
    assert report == Report(1, 0, 0, 0, 0)
    assert model.bad[3] == 0b0010
    assert model.issue(op(defs.OP_ADD, src1=3, dst=8, tag=2)) == error_report(2, PAR, S1)


def test_entry_check_of_host_results(model):
    compare = op(defs.OP_CMPQ, tag=5)
    assert model.issue(compare, error=parity_error(defs.PSRC_ENTRY)) == \
        error_report(5, PAR, ENTRY)
    model.trap_ack()
    with pytest.raises(ValueError):
        model.issue(op(defs.OP_ADD), error=parity_error(defs.PSRC_ENTRY))


def test_precise_check_error(model):
    report = model.issue(op(defs.OP_MUL, D128, 5, 6, tag=6), error=check_error(defs.CHK_DMUL))
    assert report == error_report(6, CHK, 1 << defs.CHK_DMUL)
    assert model.regs[3] == 0


def test_declarations_that_cannot_happen(model):
    with pytest.raises(ValueError):
        model.issue(Op(0x3F), error=parity_error(defs.PSRC_S0))
    with pytest.raises(ValueError):
        model.issue(op(defs.OP_ADD), error=Deferred())
    model.issue(Op(defs.OP_WRCR, host=NX))
    with pytest.raises(ValueError):
        model.issue(Op(defs.OP_DIV, D128, 0, 5, 6, 0, 3), error=Deferred())


# -----------------------------------------------------------------------------
# Deferred divide
# -----------------------------------------------------------------------------
def divide(model, fmt=D128, dst=3, tag=7):
    return model.issue(Op(defs.OP_DIV, fmt, 0, 6, 5, 0, dst, tag), error=Deferred())


@pytest.mark.parametrize("fmt,mask", [(D128, DDIV), (B128, BDIV)])
def test_deferred_divide_report_and_poison(model, fmt, mask):
    expected = Model()
    expected.regs = list(model.regs)
    quotient = expected.issue(Op(defs.OP_DIV, fmt, 0, 6, 5, 0, 3))
    assert divide(model, fmt) == error_report(7, CHK, mask)
    assert model.regs[3] == 0
    model.take_deferred()
    assert model.trap_pending and model.regs[3] == expected.regs[3]
    assert model.bad[3] == ALL_WORDS
    assert (model.cr >> defs.CR_FL_LO) & 0x1F == 0 and quotient.flags & NX
    model.trap_ack()
    assert model.issue(Op(defs.OP_MVRH, src0=3, tag=8)) == error_report(8, PAR, S0)


def test_younger_commits_behind_the_divide(model):
    divide(model)
    add = model.issue(op(defs.OP_ADD, dst=8, tag=8))
    assert add == Report(8, 0, 0, 0, 0)
    model.take_deferred()
    assert model.issue(op(defs.OP_ADD, dst=9, tag=9)) is None
    model.trap_ack()
    assert model.regs[8] == from_decimal(DEC64, Decimal("2")) and model.regs[9] == 0


def test_younger_writer_keeps_its_value(model):
    divide(model)
    model.issue(op(defs.OP_ADD, dst=3, tag=8))
    model.take_deferred()
    assert model.regs[3] == from_decimal(DEC64, Decimal("2")) and model.bad[3] == 0


@pytest.mark.parametrize("younger", [
    Op(defs.OP_MVRL, src0=3, tag=8),
    Op(defs.OP_RDCR, tag=8),
    Op(defs.OP_WRCR, tag=8),
    Op(defs.OP_SQRT, D64, 0, 1, 0, 0, 9, tag=8),
])
def test_operations_that_wait_for_the_divide(model, younger):
    divide(model)
    assert model.issue(younger) is None
    assert model.window is None and model.trap_pending and model.bad[3] == ALL_WORDS


def test_younger_trap_and_deferred_error_share_one_acknowledge(model):
    divide(model)
    assert model.issue(Op(0x3F, tag=8)) == Report(8, 0, 1, defs.CAUSE_ILL, 0)
    assert model.issue(op(defs.OP_ADD, dst=8, tag=9)) is None
    assert model.window is not None
    model.trap_ack()
    assert model.window is None and not model.trap_pending and model.bad[3] == ALL_WORDS


def test_sticky_flags_of_younger_operations(model):
    divide(model)
    load_register(model, 7, from_decimal(DEC64, Decimal("1E-300")))
    model.issue(op(defs.OP_ADD, D64, 1, 7, dst=8))
    model.take_deferred()
    assert (model.cr >> defs.CR_FL_LO) & NX


# -----------------------------------------------------------------------------
# Deferred store
# -----------------------------------------------------------------------------
def store(model, reached=False, words=(), tag=7):
    return model.issue(Op(defs.OP_ST, D128, 0, 5, 0, 0, 0, tag, 0x100),
                       error=Deferred(reached, words))


def test_dropped_store_never_reaches_memory(model):
    assert store(model) == error_report(7, CHK, STORE)
    model.issue(Op(defs.OP_ST, D64, 0, 1, 0, 0, 0, 8, 0x200))
    model.take_deferred()
    assert model.stores == [(0x200, 8, ONE_D64)] and 0x100 not in model.mem


def test_overlapping_load_waits_for_the_store(model):
    store(model)
    model.mem.update({0x200 + index: 0 for index in range(8)})
    assert model.issue(Op(defs.OP_LD, D64, dst=8, host=0x200, tag=8)).trap == 0
    assert model.issue(Op(defs.OP_LD, D64, dst=9, host=0x108, tag=9)) is None
    assert model.window is None and model.trap_pending


def test_store_failing_at_acceptance_reaches_memory(model):
    assert store(model, reached=True, words=(2,)) == error_report(7, CHK, STORE)
    assert model.stores == [(0x100, 16, THREE_D128)]
    assert model.unknown_store_bits == {0: 0xFFFFFFFF << 64}
    assert 0x108 not in model.mem and model.mem[0x100] == THREE_D128 & 0xFF
