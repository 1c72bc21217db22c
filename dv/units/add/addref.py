# ============================================================================
# addref.py : reference definitions of the compound adder outputs
# ============================================================================

W = 144
DIGITS = 36
MASK = (1 << W) - 1

FMT_D64, FMT_D128, FMT_B128 = 1, 2, 4
RNE, RTZ, RUP, RDN, RNA = 0, 1, 2, 3, 4
MODE_NONE, MODE_NEAR, MODE_AWAY = 0, 1, 2

QMIN = {FMT_D64: -398, FMT_D128: -6176}
B128_LMIN = 1 - 16383 - 112


def to_bcd(value, digits=DIGITS):
    out = 0
    for k in range(digits):
        out |= (value % 10) << (4 * k)
        value //= 10
    return out


def from_bcd(word, digits=DIGITS):
    value = 0
    for k in reversed(range(digits)):
        digit = (word >> (4 * k)) & 15
        assert digit <= 9, f"digit {digit} is not BCD"
        value = value * 10 + digit
    return value


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def round_position(fmt, sub, rsh, exp0, pref):
    """Round position l and whether it is the subnormal one."""
    dec = fmt != FMT_B128
    exact = sub and rsh == 0
    if dec:
        lcase = 1 if (sub and not exact) else 2
        lnorm = max(lcase, pref - exp0)
        lsub = QMIN[fmt] - exp0
        top = DIGITS - 1
    else:
        lcase = 29 if sub else 30
        lnorm = lcase
        lsub = B128_LMIN - exp0
        top = W - 1
    lmin = lsub >= lnorm
    return min(max(lnorm, lsub), top), lmin


def inject_mode(rm, sign, exact):
    if exact:
        return MODE_NONE
    if rm in (RNE, RNA):
        return MODE_NEAR
    if (rm == RUP and not sign) or (rm == RDN and sign):
        return MODE_AWAY
    return MODE_NONE


def injection(fmt, mode, rpos):
    """Constant ORed into X: half a unit at rpos - 1 or a unit less one."""
    dec = fmt != FMT_B128
    if mode == MODE_NEAR:
        return (5 << (4 * (rpos - 1))) if dec else (1 << (rpos - 1))
    if mode == MODE_AWAY:
        return to_bcd(10**rpos - 1) if dec else (1 << rpos) - 1
    return 0


def candidates(fmt, x, y, sub):
    """H0, H1, HC and the carry out of H0, as window words."""
    if fmt != FMT_B128:
        xv, yv = from_bcd(x), from_bcd(y)
        mod = 10**DIGITS
        total = xv + ((mod - 1 - yv) if sub else yv)
        h0 = total % mod
        return to_bcd(h0), to_bcd((h0 + 1) % mod), to_bcd(mod - 1 - h0), total >= mod
    total = x + ((~y & MASK) if sub else y)
    h0 = total & MASK
    return h0, (h0 + 1) & MASK, ~h0 & MASK, total > MASK
