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


# ----------------------------------------------------------------------------
# Residue check
# ----------------------------------------------------------------------------
GEN_LOW = 3
SPLIT, LEVELS = 2, 6


def precorrect(fmt, y, sub):
    """Second operand as the adder adds it: each digit inverted for a
    subtraction, plus 6 for a decimal addition."""
    out = 0
    for k in range(DIGITS):
        digit = (y >> (4 * k)) & 15
        if sub:
            digit = 15 - digit
        elif fmt != FMT_B128:
            digit = (digit + 6) & 15
        out |= digit << (4 * k)
    return out


def modulus(dec):
    return 9 if dec else 15


def residue(word, dec):
    total = 0
    while word:
        total += word & 15
        word >>= 4
    return total % modulus(dec)


def _levels(gen, prop, first, last):
    for level in range(first, last + 1):
        dist = 1 << (level - 1)
        gen, prop = (
            [gen[i] | (prop[i] & gen[i - dist]) if i >= dist else gen[i] for i in range(DIGITS)],
            [prop[i] & prop[i - dist] if i >= dist else prop[i] for i in range(DIGITS)],
        )
    return gen, prop


def _flip_list(values, bit):
    values = list(values)
    values[bit] ^= 1
    return values


def adder_model(dec, xi, ys, flip=None):
    """Outputs of the split adder and its node compare, with one register
    bit flipped: flip = (group, bit), named after the flop group."""
    group, bit = flip if flip else (None, 0)
    prop = xi ^ ys
    gen = xi & ys
    gprop, ggen = [], []
    for d in range(DIGITS):
        p = [(prop >> (4 * d + j)) & 1 for j in range(4)]
        g = [(gen >> (4 * d + j)) & 1 for j in range(4)]
        ggen.append(g[3] | (p[3] & g[2]) | (p[3] & p[2] & g[1]) | (p[3] & p[2] & p[1] & g[0]))
        gprop.append(p[0] & p[1] & p[2] & p[3])
    node_gen, node_prop = _levels(ggen, gprop, 1, SPLIT)
    copy_gen, copy_prop = node_gen, node_prop
    if group == "pfx_gen":
        node_gen = _flip_list(node_gen, bit)
    if group == "pfx_prop":
        node_prop = _flip_list(node_prop, bit)
    if group == "node_gen":
        copy_gen = _flip_list(copy_gen, bit)
    if group == "node_prop":
        copy_prop = _flip_list(copy_prop, bit)
    gall, pall = _levels(node_gen, node_prop, SPLIT + 1, LEVELS)
    cgall, cpall = _levels(copy_gen, copy_prop, SPLIT + 1, LEVELS)
    dout0 = gall
    dout1 = [g | p for g, p in zip(gall, pall)]
    carry0 = [0] + dout0[:-1]
    carry1 = [1] + dout1[:-1]
    node_bad = dout0 != cgall or dout1 != [g | p for g, p in zip(cgall, cpall)]
    node_bad = node_bad or group == "dec"

    # E5 flops
    gen_low = 0
    for d in range(DIGITS):
        gen_low |= ((gen >> (4 * d)) & 7) << (GEN_LOW * d)
    dec5 = dec
    if group == "prop":
        prop ^= 1 << bit
    if group == "gen":
        gen_low ^= 1 << bit
    if group == "dec":
        dec5 = not dec

    h0 = h1 = hc = 0
    for d in range(DIGITS):
        p = [(prop >> (4 * d + j)) & 1 for j in range(4)]
        g = [(gen_low >> (GEN_LOW * d + j)) & 1 for j in range(3)]
        nibble = (prop >> (4 * d)) & 15
        sums = []
        for cin in (carry0[d], carry1[d]):
            c1 = g[0] | (p[0] & cin)
            c2 = g[1] | (p[1] & g[0]) | (p[1] & p[0] & cin)
            c3 = g[2] | (p[2] & g[1]) | (p[2] & p[1] & g[0]) | (p[2] & p[1] & p[0] & cin)
            sums.append(nibble ^ (cin | (c1 << 1) | (c2 << 2) | (c3 << 3)))
        sum0, sum1 = sums
        d0 = (sum0 + 10) & 15 if dec5 and not dout0[d] else sum0
        d1 = (sum1 + 10) & 15 if dec5 and not dout1[d] else sum1
        comp = ~sum0 & 15
        dc = (comp + 10) & 15 if dec5 and dout0[d] else comp
        h0 |= d0 << (4 * d)
        h1 |= d1 << (4 * d)
        hc |= dc << (4 * d)
    cout0, cout1 = dout0[-1], dout1[-1]
    if group == "h0":
        h0 ^= 1 << bit
    if group == "h1":
        h1 ^= 1 << bit
    if group == "hc":
        hc ^= 1 << bit
    if group == "cout0":
        cout0 ^= 1
    if group == "cout1":
        cout1 ^= 1
    return dict(h0=h0, h1=h1, hc=hc, cout0=cout0, cout1=cout1, node_bad=node_bad)


def check_fires(dec, xi, ys, out, flip=None):
    """Whether the check flags the outputs: residues of H0 and H1 with their
    carry outs against X + Y and X + Y + 1, HC plus X + Y against the carry
    out of H0, and the node compare. A flipped check flop of its own is
    applied here."""
    m = modulus(dec)
    group, bit = flip if flip else (None, 0)
    pairs = []
    for d in range(DIGITS):
        pairs.append((((xi >> (4 * d)) & 15) + ((ys >> (4 * d)) & 15)) % m)
    if group == "pair":
        pairs[bit // 4] ^= 1 << (bit % 4)
    pred = sum(pairs) % m
    if group == "pred":
        pred ^= 1 << bit
    sum0 = (residue(out["h0"], dec) + out["cout0"]) % m
    sum1 = (residue(out["h1"], dec) + out["cout1"]) % m
    comp = (residue(out["hc"], dec) + pred) % m
    return bool(out["node_bad"] or sum0 != pred or sum1 != (pred + 1) % m or comp != out["cout0"])
