"""Pass programs of MUL, MUL_RELIN and the rotation opcodes, parameter-set checks and token
semantics for the sm_seq bench."""

M32 = 0xFFFFFFFF
PAGE = 4096

OP_MUL = 1
OP_MUL_RELIN = 2
OP_ROTATE = 3
OP_CONJ = 4
OP_GALOIS = 5
ROTATION_OPS = (OP_ROTATE, OP_CONJ, OP_GALOIS)

ST_DONE = 0
ST_AXI_ERROR = 1
ST_BAD_PARAM = 2

COL_LIFT = 0
COL_SCALE_A = 1
COL_SCALE_B = 2
COL_PCONV = 3
COL_MODUP = 4

MAC_TENSOR = 0
MAC_KEYIP = 1
MAC_FINISH = 2

# slot plan: tensor sets by index parity (a0, a1, b0, b1), the key-switching
# operand quad, the accumulator pairs by index parity and the finish pair
TENSOR_SET = ([0, 2, 1, 3], [4, 6, 5, 7])
QUAD = [0, 2, 1, 3]
ACC_PAIR = ([4, 5], [6, 7])
FIN_PAIR = [8, 9]
# automorphism source and destination by index parity (rotation build)
AUTO_PAIR = ([6, 7], [8, 9])

TOKEN_SEED = 0x811C9DC5
TOKEN_PRIME = 0x01000193


def fold(words):
    """Order-sensitive 32-bit token of a list of 32-bit words."""
    h = TOKEN_SEED
    for w in words:
        h = ((h ^ (w & M32)) * TOKEN_PRIME) & M32
    return h


def memory_token(addr):
    return fold([0x4D, addr & M32, addr >> 32])


class ParamSet:
    def __init__(self, logn, l, k, dnum, t=65537, q_first=0, b_first=None, p_first=None,
                 consts=0, valid=True):
        self.logn = logn
        self.l = l
        self.k = k
        self.dnum = dnum
        self.t = t
        self.q_first = q_first
        self.b_first = q_first + l if b_first is None else b_first
        self.p_first = self.b_first + k if p_first is None else p_first
        self.consts = consts
        self.valid = valid

    @property
    def alpha(self):
        # ceiling without relying on the set being valid
        if self.dnum == 0:
            return 0
        return -(-self.l // self.dnum)

    def words(self):
        cfg = ((self.logn & 0x1F) | ((self.l & 0xF) << 8) | ((self.k & 0xF) << 12)
               | ((self.dnum & 0xF) << 16) | (int(self.valid) << 31))
        bases = (self.q_first & 0x1F) | ((self.b_first & 0x1F) << 8) | ((self.p_first & 0x1F) << 16)
        return [cfg, self.t & 0x3FFFF, bases, self.consts & 0x1FFF]


class Command:
    def __init__(self, opcode, set_index, addr_a, addr_b, addr_key, addr_out, ws_base,
                 abort_after=0, galois=0):
        self.galois = galois & M32
        self.opcode = opcode
        self.set_index = set_index
        self.addr_a = addr_a
        self.addr_b = addr_b
        self.addr_key = addr_key
        self.addr_out = addr_out
        self.ws_base = ws_base
        self.abort_after = abort_after


def signed32(v):
    return v - (1 << 32) if v & (1 << 31) else v


def galois_element(op, ps, cmd):
    """g and h = g^-1 mod 2N of a rotation command that passed its checks."""
    two_n = 2 << ps.logn
    if op == OP_ROTATE:
        g = pow(5, signed32(cmd.galois) % (two_n // 4), two_n)
    elif op == OP_CONJ:
        g = two_n - 1
    else:
        g = cmd.galois
    return g, pow(g, -1, two_n)


def validate_rotation(op, ps, cmd, logn_max, l_max):
    """Checks of the rotation build: no t, k, B run or ADDR_B, and the Galois word."""
    if op not in ROTATION_OPS:
        return ST_BAD_PARAM
    if not ps.valid or not 12 <= ps.logn <= logn_max or not 1 <= ps.l <= l_max:
        return ST_BAD_PARAM
    if not 1 <= ps.dnum <= ps.l:
        return ST_BAD_PARAM
    if ps.q_first + ps.l > 32 or ps.p_first + ps.alpha > 32 or ps.consts + 4 + ps.dnum > 8192:
        return ST_BAD_PARAM
    if any(a % PAGE for a in (cmd.addr_a, cmd.addr_key, cmd.addr_out)):
        return ST_BAD_PARAM
    half_n = 1 << (ps.logn - 1)
    if op == OP_ROTATE and abs(signed32(cmd.galois)) >= half_n:
        return ST_BAD_PARAM
    if op == OP_GALOIS and (cmd.galois % 2 == 0 or cmd.galois >= 4 * half_n):
        return ST_BAD_PARAM
    return ST_DONE


def validate(op, ps, cmd, logn_max, l_max, rotation=False):
    if rotation:
        return validate_rotation(op, ps, cmd, logn_max, l_max)
    if op not in (OP_MUL, OP_MUL_RELIN):
        return ST_BAD_PARAM
    if not ps.valid:
        return ST_BAD_PARAM
    if not 12 <= ps.logn <= logn_max:
        return ST_BAD_PARAM
    if not 1 <= ps.l <= l_max:
        return ST_BAD_PARAM
    if not 1 <= ps.dnum <= ps.l:
        return ST_BAD_PARAM
    if not 1 <= ps.k <= l_max + 2:
        return ST_BAD_PARAM
    if not 2 <= ps.t <= (1 << 17) + 1:
        return ST_BAD_PARAM
    if ps.q_first + ps.l > 32 or ps.b_first + ps.k > 32 or ps.p_first + ps.alpha > 32:
        return ST_BAD_PARAM
    if ps.consts + 4 + ps.dnum > 8192:
        return ST_BAD_PARAM
    used = [cmd.addr_a, cmd.addr_b, cmd.addr_out]
    if op == OP_MUL_RELIN:
        used.append(cmd.addr_key)
    if any(a % PAGE for a in used):
        return ST_BAD_PARAM
    return ST_DONE


def digit_split(l, dnum):
    """Sizes and first limbs of the digits: the first l mod dnum digits are one larger."""
    small, extra = divmod(l, dnum)
    sizes = [small + (1 if d < extra else 0) for d in range(dnum)]
    starts = [sum(sizes[:d]) for d in range(dnum)]
    return sizes, starts


class Layout:
    """Workspace regions in limbs, in the order of the specification."""

    def __init__(self, ps):
        l, k, dnum, alpha = ps.l, ps.k, ps.dnum, ps.alpha
        self.lift = 0
        self.ten = self.lift + 4 * k
        self.z = self.ten + 3 * (l + k)
        self.cp = self.z + 3 * k
        self.ext = self.cp + 3 * l
        self.accp = self.ext + dnum * (l + alpha)
        self.conv = self.accp + 2 * alpha
        self.end = self.conv + 2 * l


class RotationLayout:
    """Workspace of the rotation engine: AC1, AC0, EXT, ACCP, CONV."""

    def __init__(self, ps):
        l, dnum, alpha = ps.l, ps.dnum, ps.alpha
        self.ac1 = 0
        self.ac0 = l
        self.ext = 2 * l
        self.accp = self.ext + dnum * (l + alpha)
        self.conv = self.accp + 2 * alpha
        self.end = self.conv + 2 * l


def expand(op, ps, cmd, table):
    """Program-order pass list of one valid command."""
    l, k, dnum, alpha = ps.l, ps.k, ps.dnum, ps.alpha
    lb = 4 << ps.logn
    words = 1 << (ps.logn - 3)
    rotation = op in ROTATION_OPS
    lay = RotationLayout(ps) if rotation else Layout(ps)
    ws = cmd.ws_base
    sizes, starts = digit_split(l, dnum)
    passes = []

    def ws_addr(limb):
        return ws + limb * lb

    def ntt(slot, entry, inverse):
        e = table[entry]
        passes.append(dict(unit="ntt", slot=slot, inverse=int(inverse), logn=ps.logn, p=e[0],
                           mu=e[1], root=e[3] if inverse else e[2], n_inv=e[4],
                           rd=set(), wr={slot}))

    def mac(opc, slots, entry, ndig=0, acc_in=0, rd=(), wr=(), skip_c=0):
        e = table[entry]
        nib = list(slots) + [0] * (8 - len(slots))
        passes.append(dict(unit="mac", op=opc, slots=nib, ndig=ndig, acc_in=acc_in, logn=ps.logn,
                           p=e[0], mu=e[1], half_p=e[6], p_inv=e[5], skip_c=skip_c,
                           rd=set(rd) - set(wr), wr=set(wr)))

    def auto(src, dst, entry, h):
        passes.append(dict(unit="auto", src=src, dst=dst, logn=ps.logn, p=table[entry][0], h=h,
                           rd={src}, wr={dst}))

    def load(slot, addr, ws_limb=None):
        passes.append(dict(unit="ld", write=0, addr=addr, words=words, slot=slot, word=0,
                           ws_limb=ws_limb, rd=set(), wr={slot}))

    def store(slot, addr, ws_limb=None):
        passes.append(dict(unit="st", write=1, addr=addr, words=words, slot=slot, word=0,
                           ws_limb=ws_limb, rd={slot}, wr=set()))

    def col(kind, in_base, out_base, n_in, n_out, digit=0, in_ws=None, out_ws=None):
        passes.append(dict(unit="col", kind=kind, digit=digit, dir=ps.consts, logn=ps.logn,
                           in_base=in_base, out_base=out_base, n_in=n_in, n_out=n_out,
                           in_ws=in_ws, out_ws=out_ws, rd=set(), wr=set()))

    def scale(m):
        col(COL_SCALE_A, ws_addr(lay.ten + m * (l + k)), ws_addr(lay.z + m * k), l + k, k,
            in_ws=lay.ten + m * (l + k), out_ws=lay.z + m * k)
        if op == OP_MUL:
            col(COL_SCALE_B, ws_addr(lay.z + m * k), cmd.addr_out + m * l * lb, k, l,
                in_ws=lay.z + m * k)
        else:
            col(COL_SCALE_B, ws_addr(lay.z + m * k), ws_addr(lay.cp + m * l), k, l,
                in_ws=lay.z + m * k, out_ws=lay.cp + m * l)

    if not rotation:
        # lift a0, a1, b0, b1 to B
        for m in range(4):
            src = cmd.addr_a if m < 2 else cmd.addr_b
            col(COL_LIFT, src + (m % 2) * l * lb, ws_addr(lay.lift + m * k), l, k,
                out_ws=lay.lift + m * k)

        # tensor over q then B, forward NTTs of j+1 ahead of the inverse NTTs of j
        span = l + k
        for j in range(span + 1):
            if j < span:
                slots = TENSOR_SET[j % 2]
                entry = ps.q_first + j if j < l else ps.b_first + j - l
                for a in range(4):
                    if j < l:
                        src = (cmd.addr_a if a < 2 else cmd.addr_b) + ((a % 2) * l + j) * lb
                        load(slots[a], src)
                    else:
                        limb = lay.lift + a * k + j - l
                        load(slots[a], ws_addr(limb), limb)
                    ntt(slots[a], entry, False)
                mac(MAC_TENSOR, slots + [slots[1], slots[2], slots[3]], entry,
                    rd=[slots[0]], wr=slots[1:])
            if j >= 1:
                jj = j - 1
                slots = TENSOR_SET[jj % 2]
                entry = ps.q_first + jj if jj < l else ps.b_first + jj - l
                for c in range(3):
                    ntt(slots[c + 1], entry, True)
                    limb = lay.ten + c * span + jj
                    store(slots[c + 1], ws_addr(limb), limb)

        if op == OP_MUL:
            for m in range(3):
                scale(m)
            return passes

    # key switching over P then q; index s covers limb l + s for s < alpha
    count = l + alpha
    chunks = (dnum + 1) // 2

    def limb_of(s):
        return l + s if s < alpha else s - alpha

    def entry_of(s):
        return ps.p_first + s if s < alpha else ps.q_first + s - alpha

    def operand_slot(par, c, dd, kk):
        if dd == 0:
            return QUAD[kk]
        if kk == 0:
            return QUAD[3]
        return ACC_PAIR[par][kk - 1] if c == 0 else FIN_PAIR[kk - 1]

    def operand_load(s, c, dd, kk):
        i = limb_of(s)
        d = 2 * c + dd
        slot = operand_slot(s % 2, c, dd, kk)
        if kk == 0:
            limb = lay.ext + d * (l + alpha) + i
            load(slot, ws_addr(limb), limb)
        else:
            load(slot, cmd.addr_key + ((2 * d + kk - 1) * (l + alpha) + i) * lb)

    # the key limbs of the first index, ahead of SCALE c2
    for dd in range(2 if dnum > 1 else 1):
        for kk in (1, 2):
            operand_load(0, 0, dd, kk)
            ntt(operand_slot(0, 0, dd, kk), entry_of(0), False)

    def modup(d, first):
        col(COL_MODUP, ws_addr(first), ws_addr(lay.ext + d * (l + alpha)), sizes[d], l + alpha,
            digit=d, in_ws=first, out_ws=lay.ext + d * (l + alpha))

    if rotation:
        # sigma_g(c1) into AC1 with MODUP of each digit after its last limb, then sigma_g(c0)
        _, h = galois_element(op, ps, cmd)
        d = 0
        for m, region in ((1, lay.ac1), (0, lay.ac0)):
            for i in range(l):
                src, dst = AUTO_PAIR[i % 2]
                load(src, cmd.addr_a + (m * l + i) * lb)
                auto(src, dst, ps.q_first + i, h)
                store(dst, ws_addr(region + i), region + i)
                if m == 1 and i + 1 == starts[d] + sizes[d]:
                    modup(d, lay.ac1 + starts[d])
                    d += 1
    else:
        scale(2)
        for d in range(dnum):
            modup(d, lay.cp + 2 * l + starts[d])
        scale(0)
        scale(1)

    for s in range(count + 1):
        if s < count:
            par = s % 2
            entry = entry_of(s)
            for c in range(chunks):
                ndig = 2 if 2 * c + 1 < dnum else 1
                used = []
                for dd in range(ndig):
                    for kk in range(3):
                        hoisted = c == 0 and s == 0 and kk != 0
                        prefetched = c == 0 and s > 0 and (dd == 0 or kk == 0)
                        if not (hoisted or prefetched):
                            operand_load(s, c, dd, kk)
                        slot = operand_slot(par, c, dd, kk)
                        if not hoisted:
                            ntt(slot, entry, False)
                        used.append(slot)
                nib = used + [0] * (6 - len(used)) + ACC_PAIR[par]
                mac(MAC_KEYIP, nib, entry, ndig=ndig, acc_in=int(c > 0), rd=used,
                    wr=ACC_PAIR[par])
            if s + 1 < count:
                for kk in range(3):
                    operand_load(s + 1, 0, 0, kk)
                if dnum >= 2:
                    operand_load(s + 1, 0, 1, 0)
        if s >= 1:
            ss = s - 1
            par = ss % 2
            entry = entry_of(ss)
            for m in range(2):
                ntt(ACC_PAIR[par][m], entry, True)
            if ss < alpha:
                for m in range(2):
                    limb = lay.accp + m * alpha + ss
                    store(ACC_PAIR[par][m], ws_addr(limb), limb)
                if ss == alpha - 1:
                    for m in range(2):
                        col(COL_PCONV, ws_addr(lay.accp + m * alpha), ws_addr(lay.conv + m * l),
                            alpha, l, in_ws=lay.accp + m * alpha, out_ws=lay.conv + m * l)
            else:
                i = ss - alpha
                for m in range(2):
                    limb = lay.conv + m * l + i
                    load(FIN_PAIR[0], ws_addr(limb), limb)
                    # the rotation adds sigma_g(c0) to acc0 and nothing to acc1
                    skip_c = int(rotation and m == 1)
                    if not skip_c:
                        limb = (lay.ac0 if rotation else lay.cp + m * l) + i
                        load(FIN_PAIR[1], ws_addr(limb), limb)
                    acc = ACC_PAIR[par][m]
                    mac(MAC_FINISH, [acc, FIN_PAIR[0], FIN_PAIR[1], acc], entry,
                        rd=FIN_PAIR[:2 - skip_c], wr=[acc], skip_c=skip_c)
                    store(acc, cmd.addr_out + (m * l + i) * lb)
    return passes


def col_counts(kind, ps, digit):
    """Input and output limb counts of a column pass."""
    l, k, alpha = ps.l, ps.k, ps.alpha
    if kind == COL_LIFT:
        return l, k
    if kind == COL_SCALE_A:
        return l + k, k
    if kind == COL_SCALE_B:
        return k, l
    if kind == COL_MODUP:
        sizes, _ = digit_split(l, ps.dnum)
        return sizes[digit], l + alpha
    return alpha, l


def execute(passes, ps):
    """Run the pass list in program order on tokens; return the written memory limbs."""
    lb = 4 << ps.logn
    slot = {}
    mem = {}
    written = {}

    def rd_mem(a):
        return mem[a] if a in mem else memory_token(a)

    for p in passes:
        u = p["unit"]
        if u == "ld":
            slot[p["slot"]] = rd_mem(p["addr"])
        elif u == "st":
            mem[p["addr"]] = slot[p["slot"]]
            written[p["addr"]] = mem[p["addr"]]
        elif u == "ntt":
            slot[p["slot"]] = fold([0x4E, p["inverse"], p["p"], p["mu"], p["root"], p["n_inv"],
                                    p["logn"], slot[p["slot"]]])
        elif u == "mac":
            s = p["slots"]
            if p["op"] == MAC_TENSOR:
                a0, a1, b0, b1 = (slot[x] for x in s[:4])
                c0 = fold([0x54, 0, p["p"], a0, b0])
                c1 = fold([0x54, 1, p["p"], a0, a1, b0, b1])
                c2 = fold([0x54, 2, p["p"], a1, b1])
                slot[s[4]], slot[s[5]], slot[s[6]] = c0, c1, c2
            elif p["op"] == MAC_KEYIP:
                acc = []
                for m in range(2):
                    words = [0x4B, p["p"], m, slot[s[6 + m]] if p["acc_in"] else 0]
                    for d in range(p["ndig"]):
                        words += [slot[s[3 * d]], slot[s[3 * d + 1 + m]]]
                    acc.append(fold(words))
                slot[s[6]], slot[s[7]] = acc
            else:
                out = fold([0x46, p["p"], p["half_p"], p["p_inv"], slot[s[0]], slot[s[1]],
                            0 if p["skip_c"] else slot[s[2]]])
                slot[s[3]] = out
        elif u == "auto":
            slot[p["dst"]] = fold([0x41, p["p"], p["h"], p["logn"], slot[p["src"]]])
        else:
            n_in, n_out = col_counts(p["kind"], ps, p["digit"])
            ins = [rd_mem(p["in_base"] + j * lb) for j in range(n_in)]
            for j in range(n_out):
                a = p["out_base"] + j * lb
                mem[a] = fold([0x43, p["kind"], p["digit"], p["dir"], p["logn"], j] + ins)
                written[a] = mem[a]
    return written


def check_program(passes):
    """Sanity checks on the program itself: no slot read before it is written."""
    filled = set()
    for p in passes:
        if p["unit"] == "mac":
            nib = p["slots"]
            if p["op"] == MAC_TENSOR:
                reads = nib[:4]
            elif p["op"] == MAC_KEYIP:
                reads = nib[:3 * p["ndig"]] + (nib[6:8] if p["acc_in"] else [])
            else:
                reads = nib[:2] if p["skip_c"] else nib[:3]
            assert all(0 <= x < 10 for x in nib)
        elif p["unit"] in ("ntt", "st"):
            reads = [p["slot"]]
        elif p["unit"] == "auto":
            reads = [p["src"]]
        else:
            reads = []
        for x in reads:
            assert x in filled, f"slot {x} read before written: {p}"
        filled |= p["wr"]
