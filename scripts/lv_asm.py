#!/usr/bin/env python3
# Levee-TDOA solver microcode assembler

import argparse
import json
import math
import struct
import sys

import numpy as np

# FPE encoding, as in lv_pkg
MAIN_OPS = {"NOP": 0, "FMA": 1, "ADD": 2, "MUL": 3, "CVT": 4, "LDX": 5, "CMP": 6,
            "SEL": 7, "ABS": 8, "NEG": 9, "CPYS": 10, "MOV": 11}
CMP_KINDS = {"LT": 0, "LE": 1, "EQ": 2, "NONFINITE": 3}
LONG_OPS = {"NOP": 0, "DIV": 1, "SQRT": 2}
MAIN_LATENCY = 6
LONG_LATENCY = 16
REGS = 128
PREDS = 8
ADDR_W = 7
SLOTS = 8
TAYLOR_LOOPS = 3
REFINE_ROWS = 3

# Predicates that reach the record
PRED_SINGULAR = 0
PRED_NEG_RADICAND = 1
PRED_DIVERGED = 2
PRED_NONFINITE = 3
PRED_AMBIGUOUS = 4
TEMP_PREDS = [4, 5, 6, 7]

# Ext sources: kind, CVT scale and the integer form each one carries
EXT_KINDS = ["NONE", "CONST", "COUNT", "REL_X", "REL_Y", "REL_Z", "REF_X", "REF_Y",
             "REF_Z", "D", "D_HI", "D_LO"]
EXT_SCALE = {"NONE": 0, "CONST": 0, "COUNT": 0, "REL_X": 12, "REL_Y": 12, "REL_Z": 12,
             "REF_X": 12, "REF_Y": 12, "REF_Z": 12, "D": 20, "D_HI": 20, "D_LO": 20}
EXT_FORMS = {
    "NONE": "int32 0",
    "CONST": "binary32 constant CONSTS[index]",
    "COUNT": "int32 job.count",
    "REL_X": "int32 geom.x[bank][ch] - geom.x[bank][ref_ch], ch of slot index, 0 if absent",
    "REL_Y": "int32 geom.y[bank][ch] - geom.y[bank][ref_ch], ch of slot index, 0 if absent",
    "REL_Z": "int32 geom.z[bank][ch] - geom.z[bank][ref_ch], ch of slot index, 0 if absent",
    "REF_X": "int32 geom.x[bank][ref_ch]",
    "REF_Y": "int32 geom.y[bank][ref_ch]",
    "REF_Z": "int32 geom.z[bank][ref_ch]",
    "D": "int32 job.range_diff[ch], ch of slot index, 0 if absent",
    "D_HI": "int32 job.range_diff[ch] with bits 7:0 cleared, 0 if absent",
    "D_LO": "int32 job.range_diff[ch] bits 7:0, 0 if absent",
}
CONSTS = [("ONE", 1.0), ("HALF", 0.5), ("EPS", 2.0 ** -18), ("THETA_MIN", 2.0 ** -6),
          ("MAGIC", 6144.0), ("INF", math.inf), ("MARGIN_REL", 2.0),
          ("MARGIN_ABS", 2.0 ** -10), ("FLAT", 2.0 ** -19), ("ULP", 2.0 ** -24)]
CONST_INDEX = {name: i for i, (name, _) in enumerate(CONSTS)}

# The solved geometry: flatness (smallest eigenvalue of the centred moment
# matrix over its trace) at least 4 FLAT
SOLVED_FLATNESS = 2.0 ** -17

# Microword fields, most significant first, as the RTL struct packs them. CVT and
# LDX carry the ext kind in src_a and its index in src_b, and CMP and SEL carry
# {cmp, sticky, pred} in src_c, because none of them reads those registers.
NOP_RUN_W = 4
LONG_INDEX_W = 6
WORD_FIELDS = [("nop_run", NOP_RUN_W), ("long_index", LONG_INDEX_W), ("op", 4), ("neg_a", 1),
               ("neg_c", 1), ("dst", ADDR_W), ("src_a", ADDR_W), ("src_b", ADDR_W),
               ("src_c", ADDR_W)]
WORD_W = sum(w for _, w in WORD_FIELDS)
LONG_FIELDS = [("op", 2), ("dst", ADDR_W), ("src_a", ADDR_W), ("src_b", ADDR_W)]
LONG_W = sum(w for _, w in LONG_FIELDS)
NOP_RUN_MAX = (1 << NOP_RUN_W) - 1


def f32_bits(x):
    return struct.unpack(">I", struct.pack(">f", x))[0]


def bits_f32(b):
    return struct.unpack(">f", struct.pack(">I", b & 0xFFFFFFFF))[0]


# Program representation
class Value:
    def __init__(self, block, name, pred=False, pin=None, prev=None):
        self.block = block
        self.name = name
        self.pred = pred
        self.pin = pin
        self.prev = prev
        self.producer = None
        self.readers = []
        self.reg = pin


class Op:
    def __init__(self, unit, op, dst, srcs, **fields):
        self.unit = unit
        self.op = op
        self.dst = dst
        self.srcs = srcs
        self.fields = fields
        self.issue = None
        self.deps = []
        self.after = []

    @property
    def latency(self):
        return MAIN_LATENCY if self.unit == "main" else LONG_LATENCY


class Block:
    def __init__(self, name, const_index=None):
        self.name = name
        self.ops = []
        self.length = 0
        self.const_index = CONST_INDEX if const_index is None else const_index

    def stagger(self, spans, depth):
        # Start a row only when the row depth places earlier has issued its last op
        for k in range(depth, len(spans)):
            inside = {id(o) for o in self.ops[spans[k][0]:spans[k][1]]}
            gate = self.ops[spans[k - depth][1] - 1]
            for o in self.ops[spans[k][0]:spans[k][1]]:
                if not any(id(s.producer) in inside for s in o.srcs.values()
                           if s.producer is not None):
                    o.after.append(gate)

    def live_in(self, name, pin, pred=False):
        return Value(self, name, pred=pred, pin=pin)

    def _emit(self, unit, op, srcs, name, pred=False, pin=None, prev=None, **fields):
        dst = Value(self, name or op.lower(), pred=pred, pin=pin, prev=prev)
        o = Op(unit, op, dst, srcs, **fields)
        dst.producer = o
        for s in srcs.values():
            s.readers.append(o)
        self.ops.append(o)
        return dst

    def fma(self, a, b, c, neg_a=False, neg_c=False, name=None, **kw):
        return self._emit("main", "FMA", {"a": a, "b": b, "c": c}, name,
                          neg_a=neg_a, neg_c=neg_c, **kw)

    def add(self, a, b, neg_a=False, neg_c=False, name=None, **kw):
        return self._emit("main", "ADD", {"a": a, "b": b}, name, neg_a=neg_a, neg_c=neg_c, **kw)

    def sub(self, a, b, name=None, **kw):
        return self.add(a, b, neg_c=True, name=name, **kw)

    def mul(self, a, b, neg_a=False, name=None, **kw):
        return self._emit("main", "MUL", {"a": a, "b": b}, name, neg_a=neg_a, **kw)

    def cvt(self, kind, index=0, name=None):
        return self._emit("main", "CVT", {}, name, ext=(kind, index))

    def const(self, cname, name=None, pin=None):
        return self._emit("main", "LDX", {}, name or cname.lower(), pin=pin,
                          ext=("CONST", self.const_index[cname]))

    def ldx(self, kind, index=0, name=None):
        return self._emit("main", "LDX", {}, name or kind.lower(), ext=(kind, index))

    def cmp(self, kind, a, b=None, pin=None, sticky_on=None, name=None):
        srcs = {"a": a}
        if b is not None:
            srcs["b"] = b
        if sticky_on is not None:
            srcs["p"] = sticky_on
            pin = sticky_on.pin
        return self._emit("main", "CMP", srcs, name or "p", pred=True, pin=pin,
                          prev=sticky_on, cmp=kind, sticky=sticky_on is not None)

    def sel(self, p, a, b, name=None, **kw):
        return self._emit("main", "SEL", {"a": a, "b": b, "p": p}, name, **kw)

    def unary(self, op, a, b=None, name=None, **kw):
        srcs = {"a": a} if b is None else {"a": a, "b": b}
        return self._emit("main", op, srcs, name, **kw)

    def div(self, a, b, name=None, **kw):
        return self._emit("div", "DIV", {"a": a, "b": b}, name, **kw)

    def sqrt(self, a, name=None, **kw):
        return self._emit("sqrt", "SQRT", {"a": a}, name, **kw)


# Shared steps of the solve
def dot_chains(blk, rows, pairs):
    # Accumulate sum over rows of row[k] * row[l] as one FMA chain per pair
    sums = {}
    for key, (k, l) in pairs.items():
        acc = None
        for row in rows:
            if acc is None:
                acc = blk.mul(row[k], row[l], name=f"sum_{key}")
            else:
                acc = blk.fma(row[k], row[l], acc, name=f"sum_{key}")
        sums[key] = acc
    return sums


def col_sums(blk, rows, keys):
    sums = {}
    for k in keys:
        acc = rows[0][k]
        for row in rows[1:]:
            acc = blk.add(acc, row[k], name=f"col_{k}")
        sums[k] = acc
    return sums


def solve3(blk, p, q, one):
    # Adjugate form: one divide, shortest exact chain for a symmetric 3x3
    c00 = blk.fma(p[1, 1], p[2, 2], blk.mul(p[1, 2], p[1, 2]), neg_c=True, name="cof")
    c01 = blk.fma(p[0, 2], p[1, 2], blk.mul(p[0, 1], p[2, 2]), neg_c=True, name="cof")
    c02 = blk.fma(p[0, 1], p[1, 2], blk.mul(p[0, 2], p[1, 1]), neg_c=True, name="cof")
    c11 = blk.fma(p[0, 0], p[2, 2], blk.mul(p[0, 2], p[0, 2]), neg_c=True, name="cof")
    c12 = blk.fma(p[0, 1], p[0, 2], blk.mul(p[0, 0], p[1, 2]), neg_c=True, name="cof")
    c22 = blk.fma(p[0, 0], p[1, 1], blk.mul(p[0, 1], p[0, 1]), neg_c=True, name="cof")
    det = blk.fma(p[0, 2], c02, blk.fma(p[0, 1], c01, blk.mul(p[0, 0], c00)), name="det")
    inv_det = blk.div(one, det, name="inv_det")
    adj = [[c00, c01, c02], [c01, c11, c12], [c02, c12, c22]]
    blk.last_adjugate = (adj, inv_det)
    return apply_adjugate(blk, adj, inv_det, q)


def dot_tree(blk, left, right):
    # Pairwise sum of products, for a shorter chain than one FMA after another
    terms = []
    for k in range(0, len(left), 2):
        term = blk.mul(left[k], right[k], name="dot")
        if k + 1 < len(left):
            term = blk.fma(left[k + 1], right[k + 1], term, name="dot")
        terms.append(term)
    while len(terms) > 1:
        terms = [blk.add(terms[k], terms[k + 1], name="dot") if k + 1 < len(terms) else terms[k]
                 for k in range(0, len(terms), 2)]
    return terms[0]


def apply_adjugate(blk, adj, inv_det, q):
    out = []
    for k in range(3):
        acc = blk.fma(adj[k][2], q[2], blk.fma(adj[k][1], q[1], blk.mul(adj[k][0], q[0])))
        out.append(blk.mul(acc, inv_det, name="sol"))
    return out


def weighted_normal(blk, rows, rhs, inv_m, n):
    # N = J^T (I - 11^T/m) J and g = J^T (I - 11^T/m) e from raw sums and column sums
    pairs = {(k, l): (k, l) for k in range(n) for l in range(k, n)}
    raw = dot_chains(blk, rows, pairs)
    rhs_raw = dot_chains(blk, rows, {k: (k, rhs) for k in range(n)})
    sums = col_sums(blk, rows, list(range(n)) + [rhs])
    scaled = {k: blk.mul(sums[k], inv_m, name="col_scaled") for k in range(n)}
    mat = {}
    for (k, l) in pairs:
        mat[k, l] = blk.fma(scaled[k], sums[l], raw[k, l], neg_a=True, name="nrm")
        mat[l, k] = mat[k, l]
    vec = [blk.fma(scaled[k], sums[rhs], rhs_raw[k], neg_a=True, name="rhs") for k in range(n)]
    return mat, vec, sums, scaled


def weighted_rhs(blk, rows, key, scaled, n):
    raw = dot_chains(blk, rows, {k: (k, key) for k in range(n)})
    total = col_sums(blk, rows, [key])[key]
    return [blk.fma(scaled[k], total, raw[k], neg_a=True, name="rhs") for k in range(n)]


def cost(blk, rows, key, sum_e, inv_m, **kw):
    see = dot_chains(blk, rows, {"ee": (key, key)})["ee"]
    mean = blk.mul(sum_e, inv_m, name="mean_e")
    return blk.fma(mean, sum_e, see, neg_a=True, **kw)


def diverge_check(blk, j_prev, j_new, consts, diverged):
    thr = blk.fma(j_prev, consts["MARGIN_REL"], consts["MARGIN_ABS"], name="thr")
    return blk.cmp("LT", thr, j_new, sticky_on=diverged, name="diverged")


class Regs:
    # Pinned registers, numbered from the top of the file
    def __init__(self):
        self.next = REGS - 1

    def take(self):
        r = self.next
        self.next -= 1
        return r


def build_program():
    pins = Regs()
    pin_p = [pins.take() for _ in range(3)]
    pin_j = pins.take()
    pin_out = {k: pins.take() for k in ("x", "y", "z", "range")}

    # Load, Chan step 1, Chan step 2
    b0 = Block("chan")
    consts = {}
    for cname in ("ONE", "HALF", "EPS", "MARGIN_REL", "MARGIN_ABS", "FLAT"):
        consts[cname] = b0.const(cname)
    one, half = consts["ONE"], consts["HALF"]
    tiny = b0.mul(consts["EPS"], consts["EPS"], name="tiny")
    zero = b0.cvt("NONE", name="zero")
    count = b0.cvt("COUNT", name="count")
    inv_m = b0.div(one, count, name="inv_m")
    slot = {}
    for j in range(1, SLOTS):
        slot[j] = {"x": b0.cvt("REL_X", j, name=f"x{j}"), "y": b0.cvt("REL_Y", j, name=f"y{j}"),
                   "z": b0.cvt("REL_Z", j, name=f"z{j}"), "d": b0.cvt("D", j, name=f"d{j}")}
    rows = []
    for j in range(1, SLOTS):
        s = slot[j]
        k = b0.fma(s["z"], s["z"], b0.fma(s["y"], s["y"], b0.mul(s["x"], s["x"])), name="k")
        h = b0.mul(b0.fma(s["d"], s["d"], k, neg_a=True), half, name="h")
        rows.append({0: s["x"], 1: s["y"], 2: s["z"], 3: s["d"], "h": h})
    a, b, _, scaled = weighted_normal(b0, rows, "h", inv_m, 4)

    # Geometry test on the centred moment matrix. Its minors are formed without
    # a divide, so a zero entry cannot become a NaN that passes the compare.
    singular, trace = flat_geometry(b0, a, consts["FLAT"], zero)

    # LDL^T elimination
    tau = b0.const(TAU_NAME, name="tau")
    fourth_pivot = {}

    def floor_fourth(k, pivot):
        if k < 3:
            return pivot
        # Floor a vanishing fourth pivot, so that theta stays finite on the
        # line that the range start follows
        fourth_pivot["raw"] = pivot
        thr = b0.mul(a[k, k], tau, name="piv_thr")
        square = b0.cmp("LE", pivot, thr, name="square")
        fourth_pivot["square"] = b0.sel(square, b0.unary("NEG", one), one, name="square_sign")
        least = b0.fma(a[k, k], consts["EPS"], tiny, name="pivot_least")
        vanishing = b0.cmp("LE", pivot, least, name="pivot_vanishing")
        return b0.sel(vanishing, least, pivot, name="pivot_floor")

    mult, u, inv_piv = ldl_factor(b0, a, 4, one, floor_fourth)
    fourth, square = fourth_pivot["raw"], fourth_pivot["square"]
    theta = ldl_solve(b0, b, mult, u, inv_piv)

    # One refinement step from a grid point, with an exactly formed residual
    magic = b0.const("MAGIC")
    grid = [b0.sub(b0.add(theta[k], magic), magic, name="theta_grid") for k in range(4)]
    twice = [b0.add(grid[k], grid[k], name="theta_twice") for k in range(4)]
    spans = []
    for j, row in zip(range(1, SLOTS), rows):
        first = len(b0.ops)
        row["res"] = step1_residual(b0, slot[j], j, twice)
        spans.append((first, len(b0.ops)))
    b0.stagger(spans, REFINE_ROWS)
    delta = ldl_solve(b0, weighted_rhs(b0, rows, "res", scaled, 4), mult, u, inv_piv)
    theta = [b0.fma(delta[k], half, grid[k], name=f"theta{k}") for k in range(4)]

    # Chan step 2: weights D N D / 4 with small theta clamped
    theta_min = b0.const("THETA_MIN")
    clamped = []
    for i in range(4):
        mag = b0.unary("ABS", theta[i], name="theta_mag")
        small = b0.cmp("LT", mag, theta_min, name="theta_small")
        signed_min = b0.unary("CPYS", theta_min, theta[i], name="theta_min_signed")
        clamped.append(b0.sel(small, signed_min, theta[i], name="theta_clamped"))
    pair01 = b0.mul(clamped[0], clamped[1], name="theta_pair")
    pair23 = b0.mul(clamped[2], clamped[3], name="theta_pair")
    inv_all = b0.div(half, b0.mul(pair01, pair23), name="half_inv_prod")
    others = [b0.mul(clamped[1], pair23), b0.mul(clamped[0], pair23),
              b0.mul(clamped[3], pair01), b0.mul(clamped[2], pair01)]
    half_inv = [b0.mul(others[i], inv_all, name="half_inv_theta") for i in range(4)]
    w = {}
    for k in range(4):
        for l in range(k, 4):
            w[k, l] = b0.mul(b0.mul(a[k, l], half_inv[k]), half_inv[l], name="w")
            w[l, k] = w[k, l]
    g = [b0.add(w[k, 3], w[3, 3], name="g") for k in range(3)]
    pm = {}
    for k in range(3):
        for l in range(k, 3):
            pm[k, l] = b0.add(b0.add(w[k, l], w[k, 3]), g[l], name="p2")
            pm[l, k] = pm[k, l]

    # Solve for the change of theta^2 that the range constraint asks for
    mismatch = b0.mul(theta[3], theta[3], name="mismatch")
    for k in range(3):
        mismatch = b0.fma(theta[k], theta[k], mismatch, neg_a=True, name="mismatch")
    change = solve3(b0, pm, [b0.mul(g[k], mismatch, name="q2") for k in range(3)], one)
    chan = []
    radicand = None
    for k in range(3):
        sq = b0.fma(theta[k], theta[k], change[k], name="square")
        neg = b0.cmp("LT", sq, zero, name="neg")
        rad = b0.sel(neg, zero, sq, name="radicand")
        chan.append(b0.unary("CPYS", b0.sqrt(rad, name="root"), theta[k], name=f"chan{k}"))
        if radicand is None:
            radicand = sq
        else:
            radicand = b0.sel(neg, sq, radicand, name="radicand_min")

    start = range_start(b0, rows, theta, delta, mult, fourth, a[3, 3], trace, consts, zero,
                        inv_m, mismatch, square, radicand)
    chan = [b0.sel(start["use"], start["p"][k], chan[k], name=f"start{k}") for k in range(3)]

    # Loop entry state
    for k in range(3):
        b0.unary("MOV", chan[k], name=f"p{k}", pin=pin_p[k])
    b0.const("INF", name="j_prev", pin=pin_j)
    b0.cmp("LT", one, zero, pin=PRED_DIVERGED, name="diverged_clear")

    # Plain Gauss-Newton iteration, run TAYLOR_LOOPS times
    b1 = Block("taylor")
    p_in = [b1.live_in(f"p{k}", pin_p[k]) for k in range(3)]
    j_in = b1.live_in("j_prev", pin_j)
    div_in = b1.live_in("diverged", PRED_DIVERGED, pred=True)
    r0, ir0 = slot_range(b1, p_in, one, tiny)
    u0 = [b1.mul(p_in[k], ir0, name="u0") for k in range(3)]
    rows = []
    for j in range(1, SLOTS):
        s = slot[j]
        av = [b1.sub(p_in[0], s["x"]), b1.sub(p_in[1], s["y"]), b1.sub(p_in[2], s["z"])]
        rj, irj = slot_range(b1, av, one)
        e = b1.sub(s["d"], b1.sub(rj, r0), name="e")
        row = {k: b1.sub(b1.mul(av[k], irj), u0[k], name="jac") for k in range(3)}
        row["e"] = e
        rows.append(row)
    hm, gv, sums, _ = weighted_normal(b1, rows, "e", inv_m, 3)
    j_new = cost(b1, rows, "e", sums["e"], inv_m, name="j")
    diverge_check(b1, j_in, j_new, consts, div_in)
    dx = solve3(b1, hm, gv, one)
    for k in range(3):
        b1.add(p_in[k], dx[k], name=f"p{k}", pin=pin_p[k], prev=p_in[k])
    b1.unary("MOV", j_new, name="j_prev", pin=pin_j, prev=j_in)

    # Compensated last iteration, final cost and the record values
    b2 = Block("final")
    p_in = [b2.live_in(f"p{k}", pin_p[k]) for k in range(3)]
    j_in = b2.live_in("j_prev", pin_j)
    diverged = b2.live_in("diverged", PRED_DIVERGED, pred=True)
    magic = b2.const("MAGIC", name="magic")
    pq = [b2.sub(b2.add(p_in[k], magic), magic, name="p_grid") for k in range(3)]
    r0, c0, hir0 = slot_range_exact(b2, pq, one, half, tiny)
    ir0 = b2.add(hir0, hir0, name="inv_r")
    u0 = [b2.mul(pq[k], ir0, name="u0") for k in range(3)]
    rows = []
    for j in range(1, SLOTS):
        s = slot[j]
        av = [b2.sub(pq[0], s["x"]), b2.sub(pq[1], s["y"]), b2.sub(pq[2], s["z"])]
        rj, cj, hirj = slot_range_exact(b2, av, one, half)
        irj = b2.add(hirj, hirj, name="inv_r")
        d_hi = b2.cvt("D_HI", j, name=f"d_hi{j}")
        d_lo = b2.cvt("D_LO", j, name=f"d_lo{j}")
        # The reference is the nearest hydrophone, so r_j >= r_0 and Fast2Sum is exact
        diff = b2.sub(rj, r0, name="range_diff")
        diff_lo = b2.add(r0, b2.sub(diff, rj), neg_a=True, neg_c=True, name="range_diff_lo")
        e = b2.add(b2.sub(d_hi, diff), b2.add(b2.sub(d_lo, diff_lo), b2.sub(c0, cj)), name="e")
        uj = [b2.mul(av[k], irj, name="u") for k in range(3)]
        row = {k: b2.sub(uj[k], u0[k], name="jac") for k in range(3)}
        row.update(e=e, u=uj, hir=hirj)
        rows.append(row)
    hm, gv, sums, scaled = weighted_normal(b2, rows, "e", inv_m, 3)
    j3 = cost(b2, rows, "e", sums["e"], inv_m, name="j")
    diverged = diverge_check(b2, j_in, j3, consts, diverged)
    dx = solve3(b2, hm, gv, one)
    adjugate, inv_det = b2.last_adjugate
    p4 = [b2.add(pq[k], dx[k], name="step4") for k in range(3)]

    # Cost after the step, from a second-order expansion of every range about the grid point
    step_sq = b2.fma(dx[2], dx[2], b2.fma(dx[1], dx[1], b2.mul(dx[0], dx[0])), name="step_sq")

    def range_change(u, hir):
        along = b2.fma(u[2], dx[2], b2.fma(u[1], dx[1], b2.mul(u[0], dx[0])), name="along")
        bend = b2.mul(b2.fma(along, along, step_sq, neg_a=True), hir, name="bend")
        return b2.add(along, bend, name="range_change")

    change0 = range_change(u0, hir0)
    for row in rows:
        moved = b2.sub(range_change(row["u"], row["hir"]), change0, name="moved")
        row["e_next"] = b2.sub(row["e"], moved, name="e_next")
    sum_e = col_sums(b2, rows, ["e_next"])["e_next"]
    j4 = cost(b2, rows, "e_next", sum_e, inv_m, name="j")
    diverged = diverge_check(b2, j3, j4, consts, diverged)

    # Solve once more with the same factors on the expanded residuals. This
    # removes the quadratic error of a long last step, which a flat field
    # magnifies into centimetres.
    # The Jacobian rows are u_j - u_0, so the sums use the unit vectors that
    # are still live rather than keeping every row of J
    raw = {k: dot_tree(b2, [row["u"][k] for row in rows], [row["e_next"] for row in rows])
           for k in range(3)}
    shift = [b2.add(u0[k], scaled[k], name="rhs_shift") for k in range(3)]
    gv2 = [b2.fma(shift[k], sum_e, raw[k], neg_a=True, name="rhs") for k in range(3)]
    dx2 = apply_adjugate(b2, adjugate, inv_det, gv2)
    p4 = [b2.add(p4[k], dx2[k], name=f"taylor{k}") for k in range(3)]
    q4 = b2.fma(p4[2], p4[2], b2.fma(p4[1], p4[1], b2.mul(p4[0], p4[0])))
    taylor_range = b2.sqrt(q4, name="taylor_range")

    # Set AMBIGUOUS only here, because the chan block needs predicate 4 as a temporary
    b2.cmp("LE", start["excess"], zero, pin=PRED_AMBIGUOUS, name="ambiguous")

    # Reported fix, absolute coordinates
    chan_q = b2.fma(chan[2], chan[2], b2.fma(chan[1], chan[1], b2.mul(chan[0], chan[0])))
    chan_range = b2.sqrt(chan_q, name="chan_range")
    refs = [b2.cvt("REF_X", name="ref_x"), b2.cvt("REF_Y", name="ref_y"),
            b2.cvt("REF_Z", name="ref_z")]
    nonfinite = None
    for k, key in enumerate(("x", "y", "z", "range")):
        if k < 3:
            rel = b2.sel(diverged, chan[k], p4[k], name="rel")
            out = b2.add(rel, refs[k], name=key, pin=pin_out[key])
        else:
            out = b2.sel(diverged, chan_range, taylor_range, name=key, pin=pin_out[key])
        if nonfinite is None:
            nonfinite = b2.cmp("NONFINITE", out, pin=PRED_NONFINITE, name="nonfinite")
        else:
            nonfinite = b2.cmp("NONFINITE", out, sticky_on=nonfinite, name="nonfinite")
    return [b0, b1, b2], pin_out


TAU_NAME = "THETA_MIN"


def flat_geometry(blk, a, flat, zero):
    # Leading minors of N - FLAT trace(N) I, each compared with zero
    diag, minor01, scaled_det, trace = flat_minors(blk, a, flat)
    singular = blk.cmp("LE", diag[0], zero, pin=PRED_SINGULAR, name="singular")
    singular = blk.cmp("LE", minor01, zero, sticky_on=singular, name="singular")
    return blk.cmp("LE", scaled_det, zero, sticky_on=singular, name="singular"), trace


def flat_minors(blk, a, flat, extra=None):
    # First entry, leading 2x2 minor and first entry times det of N - FLAT trace(N) I,
    # with extra added to the trace when given
    trace = blk.add(blk.add(a[0, 0], a[1, 1]), a[2, 2], name="trace")
    scale = trace if extra is None else blk.add(trace, extra, name="flat_scale")
    shift = blk.mul(scale, flat, name="flat_shift")
    diag = [blk.sub(a[k, k], shift, name="shifted") for k in range(3)]
    minor01 = blk.fma(diag[0], diag[1], blk.mul(a[0, 1], a[0, 1]), neg_c=True, name="minor01")
    minor02 = blk.fma(diag[0], diag[2], blk.mul(a[0, 2], a[0, 2]), neg_c=True, name="minor02")
    cross = blk.fma(diag[0], a[1, 2], blk.mul(a[0, 1], a[0, 2]), neg_c=True, name="minor_cross")
    # det(N') times its first diagonal entry, by the Sylvester identity
    scaled_det = blk.fma(minor01, minor02, blk.mul(cross, cross), neg_c=True, name="scaled_det")
    return diag, minor01, scaled_det, trace


def range_start(blk, rows, theta, delta, mult, pivot, a33, trace, consts, zero, inv_m,
                mismatch, square, radicand):
    one = consts["ONE"]
    # R0 direction, N^-1 c = L^-T l3
    pb2 = mult[3, 2]
    pb1 = blk.fma(mult[2, 1], pb2, mult[3, 1], neg_a=True, name="pb")
    pb0 = blk.fma(mult[2, 0], pb2, blk.fma(mult[1, 0], pb1, mult[3, 0], neg_a=True),
                  neg_a=True, name="pb")
    pb = [pb0, pb1, pb2]

    # Quadratic a u^2 - 2 b u - mismatch = 0 for r = theta_r + u on the line
    # theta_xyz - u pb, centred on step 1 so that a steep line keeps its precision
    qa = blk.fma(pb[2], pb[2], blk.fma(pb[1], pb[1], blk.fma(pb[0], pb[0], one, neg_c=True)),
                 name="qa")
    qb = blk.fma(theta[2], pb[2], blk.fma(theta[1], pb[1], blk.fma(theta[0], pb[0], theta[3])),
                 name="qb")
    disc = blk.fma(qb, qb, blk.mul(qa, mismatch), name="disc")
    neg = blk.cmp("LT", disc, zero, name="disc_neg")
    root = blk.sqrt(blk.sel(neg, zero, disc), name="disc_root")
    q = blk.add(qb, blk.unary("CPYS", root, qb), name="qq")
    steps = [blk.div(q, qa, name="u1"),
             blk.div(blk.unary("NEG", mismatch, name="offset"), q, name="u2")]

    # Step nearest the minimum of the linear residual along the line. The
    # residual at step 1 is the exact one of the refinement moved by the
    # correction, because the fourth pivot of A is unreliable here.
    res_rows = []
    for row in rows:
        acc = blk.fma(row[0], delta[0], row["res"], neg_a=True, name="rho_t")
        acc = blk.fma(row[1], delta[1], acc, neg_a=True, name="rho_t")
        acc = blk.fma(row[2], delta[2], acc, neg_a=True, name="rho_t")
        rho_t = blk.fma(row[3], delta[3], acc, neg_a=True, name="rho_t")
        acc = blk.fma(row[0], pb[0], row[3], neg_a=True, name="rho_b")
        acc = blk.fma(row[1], pb[1], acc, neg_a=True, name="rho_b")
        rho_b = blk.fma(row[2], pb[2], acc, neg_a=True, name="rho_b")
        res_rows.append({"t": rho_t, "b": rho_b})
    total = col_sums(blk, res_rows, ["t", "b"])
    mean_b = blk.mul(total["b"], inv_m, name="mean_b")
    sums = dot_chains(blk, res_rows, {"bb": ("b", "b"), "tb": ("t", "b")})
    spread_b = blk.fma(mean_b, total["b"], sums["bb"], neg_a=True, name="spread_b")
    cross = blk.mul(blk.fma(mean_b, total["t"], sums["tb"], neg_a=True), consts["HALF"],
                    name="cross")
    inf = blk.const("INF", name="inf")
    dist = []
    for u in steps:
        gap = blk.unary("ABS", blk.fma(spread_b, u, cross, neg_c=True), name="gap")
        r = blk.add(theta[3], u, name="r_cand")
        # A NaN range fails this compare too, so it is never admissible
        fine = blk.cmp("LE", zero, r, name="r_fine")
        dist.append(blk.sel(fine, gap, inf, name="dist"))
    second = blk.cmp("LT", dist[1], dist[0], name="second")
    u = blk.sel(second, steps[1], steps[0], name="u_start")
    p = [blk.fma(u, pb[k], theta[k], neg_a=True, name="p_start") for k in range(3)]

    # Range start when A is near singular or step 2 met a negative radicand.
    # Also take it when the fourth pivot is below 2**-17 of the scale that
    # rounds it, because refinement then leaves theta metres off along the
    # line and step 2 can start the iterations in another basin.
    slope = blk.add(qa, one, name="line_slope")
    scale = blk.fma(slope, trace, a33, name="line_scale")
    unresolved = blk.mul(scale, consts["EPS"], name="pivot_unresolved")
    half_pivot = blk.mul(pivot, consts["HALF"], name="half_pivot")
    use = blk.cmp("LT", square, zero, name="use")
    use = blk.cmp("LE", half_pivot, unresolved, sticky_on=use, name="use")
    use = blk.cmp("LT", radicand, zero, sticky_on=use, name="use")

    # A disc below zero by less than its rounding is a double root, not a miss
    slack = blk.mul(blk.mul(qa, blk.mul(theta[3], theta[3])), consts["EPS"], name="disc_slack")
    disc_low = blk.add(disc, slack, name="disc_low")
    used_rad = blk.sel(use, disc_low, radicand, name="used_radicand")
    blk.cmp("LT", used_rad, zero, pin=PRED_NEG_RADICAND, name="neg_radicand")

    # The range along the line is not determined when the fourth pivot and the
    # residual weight B are both below the rounding of the terms that form
    # them, about ULP (A33 + |pb|^2 trace(N)). A wrong root then fits every
    # equation to within rounding, and neither the residual nor the sign of a
    # range formed with that much cancellation can choose. A line that hardly
    # moves the position (|pb|^2 below EPS, as with every d = 0) leaves one
    # position whatever the root.
    lower = blk.cmp("LT", pivot, spread_b, name="pivot_lower")
    weight = blk.sel(lower, pivot, spread_b, name="range_weight")
    fixed = blk.cmp("LT", slope, consts["EPS"], name="line_fixed")
    weight = blk.sel(fixed, inf, weight, name="range_weight")
    level = blk.sel(use, weight, inf, name="ambiguity_level")
    floor = blk.mul(scale, blk.const("ULP"), name="ambiguity_floor")
    excess = blk.sub(level, floor, name="ambiguity_excess")
    return {"use": use, "p": p, "excess": excess}


def ldl_factor(blk, a, n, one, pivot_hook=None):
    # Factor without pivoting, one reciprocal per pivot
    u = dict(a)
    inv_piv = []
    mult = {}
    for k in range(n):
        pivot = u[k, k] if pivot_hook is None else pivot_hook(k, u[k, k])
        inv_piv.append(blk.div(one, pivot, name="inv_piv"))
        for i in range(k + 1, n):
            mult[i, k] = blk.mul(u[k, i], inv_piv[k], name="l")
            for j in range(i, n):
                u[i, j] = blk.fma(mult[i, k], u[k, j], u[i, j], neg_a=True, name="u")
    return mult, u, inv_piv


def ldl_solve(blk, rhs, mult, u, inv_piv, n=4):
    # With u given, back-substitute with D L^T, otherwise scale by 1/D first
    rhs = list(rhs)
    for k in range(n):
        for i in range(k + 1, n):
            rhs[i] = blk.fma(mult[i, k], rhs[k], rhs[i], neg_a=True, name="fwd")
    x = [None] * n
    for i in reversed(range(n)):
        if u is None:
            acc = blk.mul(rhs[i], inv_piv[i], name="scaled_fwd")
            for j in range(n - 1, i, -1):
                acc = blk.fma(mult[j, i], x[j], acc, neg_a=True, name="bs")
            x[i] = acc
        else:
            acc = rhs[i]
            for j in range(n - 1, i, -1):
                acc = blk.fma(u[i, j], x[j], acc, neg_a=True, name="bs")
            x[i] = blk.mul(acc, inv_piv[i], name="sol")
    return x


def step1_residual(blk, s, j, twice):
    # Twice the row residual h - g.theta at the grid point, as
    # sum_k s_k (s_k - 2 t_k) - d (d + 2 t_r). Every factor is exact, the
    # products are split by FMA and the big terms are added by TwoSum.
    d_hi = blk.cvt("D_HI", j, name=f"d_hi{j}")
    d_lo = blk.cvt("D_LO", j, name=f"d_lo{j}")
    factors = [(s["x"], blk.sub(s["x"], twice[0])), (s["y"], blk.sub(s["y"], twice[1])),
               (s["z"], blk.sub(s["z"], twice[2])), (d_hi, blk.add(d_hi, twice[3]))]
    hi = [blk.mul(f, g, name="prod") for f, g in factors]
    lo = [blk.fma(f, g, h, neg_c=True, name="prod_err") for (f, g), h in zip(factors, hi)]
    s1, l1 = two_sum(blk, hi[0], hi[1])
    s2, l2 = two_sum(blk, s1, hi[2])
    big = blk.sub(s2, hi[3], name="res_big")
    lows = blk.add(blk.add(l1, l2), blk.add(blk.add(lo[0], lo[1]), blk.sub(lo[2], lo[3])))
    tail = blk.mul(d_lo, blk.add(factors[3][1], d_hi), name="res_dlo")
    return blk.add(big, blk.sub(lows, tail), name="res")


def slot_range(blk, av, one, tiny=None):
    # tiny keeps 1/q finite for a target on the reference hydrophone
    first = blk.mul(av[0], av[0]) if tiny is None else blk.fma(av[0], av[0], tiny)
    q = blk.fma(av[2], av[2], blk.fma(av[1], av[1], first), name="q")
    r = blk.sqrt(q, name="r")
    inv_q = blk.div(one, q, name="inv_q")
    return r, blk.mul(r, inv_q, name="inv_r")


def slot_range_exact(blk, av, one, half, tiny=None):
    # Range as r + c with |q - (r + c)^2| near 2^-48 q. The grid point makes every
    # coordinate difference exact, and both Fast2Sum steps meet their order
    # condition because rr is at least every square up to one rounding.
    sq = [blk.mul(av[k], av[k], name="sq") for k in range(3)]
    sq_err = [blk.fma(av[k], av[k], sq[k], neg_c=True, name="sq_err") for k in range(3)]
    q = blk.add(blk.add(sq[0], sq[1]), sq[2], name="q")
    r = blk.sqrt(q, name="r")
    inv_q = blk.div(half, q if tiny is None else blk.add(q, tiny), name="half_inv_q")
    hir = blk.mul(r, inv_q, name="half_inv_r")
    rr = blk.mul(r, r, name="rr")
    rr_err = blk.fma(r, r, rr, neg_c=True, name="rr_err")
    s1 = blk.add(rr, sq[0], neg_a=True, name="s1")
    s1_lo = blk.sub(sq[0], blk.add(s1, rr), name="s1_lo")
    s2 = blk.add(s1, sq[1], name="s2")
    s2_lo = blk.sub(sq[1], blk.sub(s2, s1), name="s2_lo")
    s3 = blk.add(s2, sq[2], name="s3")
    small = blk.add(blk.add(s1_lo, s2_lo),
                    blk.add(blk.add(sq_err[0], sq_err[1]), blk.sub(sq_err[2], rr_err)))
    gap = blk.add(s3, small, name="q_minus_rr")
    corr = blk.mul(gap, hir, name="r_corr")
    return r, corr, hir


def two_sum(blk, a, b):
    # Split a + b into hi + lo exactly
    s = blk.add(a, b, name="ts_hi")
    bb = blk.sub(s, a, name="ts_bb")
    da = blk.sub(a, blk.sub(s, bb), name="ts_da")
    db = blk.sub(b, bb, name="ts_db")
    return s, blk.add(da, db, name="ts_lo")


# Static list scheduling. The chan block is bound by its issue slots, and a
# pressure margin of 3 registers gives it the shortest schedule.
PRESSURE_MARGIN = 3
ALPHA = {"chan": 0.0, "taylor": 0.0, "final": 0.4}


def schedule(blk, limit, alpha=0.0):
    index = {id(o): i for i, o in enumerate(blk.ops)}
    for o in blk.ops:
        o.deps = [(g, 0) for g in o.after]
        for s in o.srcs.values():
            if s.producer is not None and s.block is blk and id(s.producer) in index:
                o.deps.append((s.producer, s.producer.latency))
        prev = o.dst.prev
        if prev is not None:
            for r in prev.readers:
                if r is not o and id(r) in index:
                    o.deps.append((r, 0))
            if prev.producer is not None and id(prev.producer) in index:
                o.deps.append((prev.producer, prev.producer.latency))
    succs = {id(o): [] for o in blk.ops}
    for o in blk.ops:
        for d, lat in o.deps:
            succs[id(d)].append((o, lat))
    prio = {}
    for o in reversed(blk.ops):
        prio[id(o)] = max([lat + prio[id(s)] for s, lat in succs[id(o)]] + [o.latency])
    # Under register pressure, prefer ops that free as many registers as they take
    tracked = {id(v) for o in blk.ops for v in [o.dst] if not v.pred and v.pin is None
               and v.readers and all(r.dst.block is blk for r in v.readers)}
    waiting = {id(o.dst): len({id(r) for r in o.dst.readers}) for o in blk.ops}
    live = 0

    def net(o):
        freed = {id(s) for s in o.srcs.values() if id(s) in tracked and waiting[id(s)] == 1}
        return int(id(o.dst) in tracked) - len(freed)

    pending = list(blk.ops)
    busy = {"div": 0, "sqrt": 0}
    t = 0
    end = 0
    stalled = 0
    while pending:
        ready = [o for o in pending
                 if all(d.issue is not None and d.issue + lat <= t for d, lat in o.deps)]
        mains = [o for o in ready if o.unit == "main"]
        longs = [o for o in ready if o.unit != "main" and busy[o.unit] <= t]
        for group in (mains, longs):
            if group:
                if live >= limit:
                    best = max(group, key=lambda o: (-net(o), prio[id(o)], -index[id(o)]))
                    # Wait for results in flight rather than open more values
                    if net(best) > 0 and t < end and stalled < LONG_LATENCY:
                        stalled += 1
                        continue
                else:
                    best = max(group, key=lambda o: (prio[id(o)] - alpha * index[id(o)],
                                                     -index[id(o)]))
                stalled = 0
                live += net(best)
                for s in set(best.srcs.values()):
                    waiting[id(s)] = waiting.get(id(s), 0) - 1
                best.issue = t
                if best.unit != "main":
                    busy[best.unit] = t + LONG_LATENCY
                pending.remove(best)
                end = max(end, t + best.latency)
        t += 1
    blk.length = end

    # Move every op as late as its consumers allow, to shorten register lifetimes
    main_at = {o.issue: o for o in blk.ops if o.unit == "main"}
    long_at = {o.issue: o for o in blk.ops if o.unit != "main"}
    for o in reversed(blk.ops):
        latest = min([s.issue - lat for s, lat in succs[id(o)]] + [end - o.latency])
        for t in range(latest, o.issue, -1):
            if o.unit == "main":
                if t in main_at:
                    continue
                del main_at[o.issue]
                main_at[t] = o
            else:
                if t in long_at or any(abs(u.issue - t) < LONG_LATENCY for u in long_at.values()
                                       if u.unit == o.unit and u is not o):
                    continue
                del long_at[o.issue]
                long_at[t] = o
            o.issue = t
            break


# Register and predicate allocation
def find_globals(blocks):
    out = []
    for b in blocks:
        for o in b.ops:
            v = o.dst
            if v.pin is None and not v.pred and any(r.dst.block is not b for r in v.readers):
                out.append(v)
    return out


def allocate(blocks):
    used_pins = {v.pin for b in blocks for o in b.ops for v in [o.dst] if v.pin is not None
                 and not v.pred}
    globals_ = find_globals(blocks)
    free = [r for r in range(REGS) if r not in used_pins]
    if len(globals_) > len(free):
        raise SystemExit("lv_asm: out of registers for values that cross blocks")
    for v, r in zip(globals_, free):
        v.reg = r
    temp_regs = free[len(globals_):]
    peak = 0
    for b in blocks:
        peak = max(peak, linear_scan(b, [o.dst for o in b.ops if not o.dst.pred
                                          and o.dst.reg is None], temp_regs, "register"))
        # A predicate pinned in a block is no temporary there
        pinned = {o.dst.pin for o in b.ops if o.dst.pred and o.dst.pin is not None}
        linear_scan(b, [o.dst for o in b.ops if o.dst.pred and o.dst.pin is None],
                    [p for p in TEMP_PREDS if p not in pinned], "predicate")
    return len(globals_), len(temp_regs), peak


def linear_scan(blk, values, pool, what):
    spans = []
    for v in values:
        start = v.producer.issue + 1
        reads = [r.issue for r in v.readers]
        end = max(reads + [v.producer.issue + v.producer.latency])
        spans.append((start, end, v))
    spans.sort(key=lambda s: (s[0], s[1]))
    active = []
    free = sorted(pool)
    peak = 0
    for start, end, v in spans:
        for item in list(active):
            if item[0] < start:
                active.remove(item)
                free.append(item[1])
        if not free:
            raise SystemExit(f"lv_asm: out of {what}s in block {blk.name}")
        free.sort()
        v.reg = free.pop(0)
        active.append((end, v.reg))
        peak = max(peak, len(active))
    return peak


# Flattening, microwords and the operation list
def encode_main(o, ext_scale=None):
    f = {"op": MAIN_OPS[o.op], "neg_a": int(o.fields.get("neg_a", False)),
         "neg_c": int(o.fields.get("neg_c", False)), "dst": 0, "src_a": 0, "src_b": 0,
         "src_c": 0, "cmp": 0, "sticky": 0, "pred": 0, "scale": 0,
         "ext_kind": "NONE", "ext_index": 0}
    if o.op == "CMP":
        f["pred"] = o.dst.reg
        f["cmp"] = CMP_KINDS[o.fields["cmp"]]
        f["sticky"] = int(o.fields["sticky"])
    else:
        f["dst"] = o.dst.reg
    if o.op == "SEL":
        f["pred"] = o.srcs["p"].reg
    for key, name in (("a", "src_a"), ("b", "src_b"), ("c", "src_c")):
        if key in o.srcs:
            f[name] = o.srcs[key].reg
    if "ext" in o.fields:
        f["ext_kind"], f["ext_index"] = o.fields["ext"]
        scales = EXT_SCALE if ext_scale is None else ext_scale
        f["scale"] = scales[f["ext_kind"]] if o.op == "CVT" else 0
    return f


def encode_long(o):
    return {"op": LONG_OPS[o.op], "dst": o.dst.reg, "src_a": o.srcs["a"].reg,
            "src_b": o.srcs["b"].reg if "b" in o.srcs else 0}


def block_cycles(blk):
    cycles = [[None, None] for _ in range(blk.length)]
    for o in blk.ops:
        cycles[o.issue][0 if o.unit == "main" else 1] = o
    return cycles


def microwords(blocks, loop=None, ext_kinds=None, ext_scale=None):
    # One word per busy cycle, idle cycles folded into nop_run
    kinds = EXT_KINDS if ext_kinds is None else ext_kinds
    words = []
    longs = []
    loop_first = loop_last = None
    for b in blocks:
        if b is loop:
            loop_first = len(words)
        cycles = block_cycles(b)
        t = 0
        while t < len(cycles):
            main, long_ = cycles[t]
            w = {name: 0 for name, _ in WORD_FIELDS}
            if main is not None:
                f = encode_main(main, ext_scale)
                for name in ("op", "neg_a", "neg_c", "dst", "src_a", "src_b", "src_c"):
                    w[name] = f[name]
                if main.op in ("CVT", "LDX"):
                    w["src_a"] = kinds.index(f["ext_kind"])
                    w["src_b"] = f["ext_index"]
                if main.op in ("CMP", "SEL"):
                    w["src_c"] = (f["cmp"] << 4) | (f["sticky"] << 3) | f["pred"]
            if long_ is not None:
                longs.append(encode_long(long_))
                w["long_index"] = len(longs)
            t += 1
            while t < len(cycles) and cycles[t] == [None, None] and w["nop_run"] < NOP_RUN_MAX:
                w["nop_run"] += 1
                t += 1
            words.append(w)
        if b is loop:
            loop_last = len(words) - 1
    if len(longs) >= 1 << LONG_INDEX_W:
        raise SystemExit("lv_asm: too many long operations for the long table")
    return words, longs, loop_first, loop_last


def operation_list(timeline, ext_scale=None):
    # Every issued cycle over the whole run, as the model steps it
    ops = []
    for b, base in timeline:
        for t, (main, long_) in enumerate(block_cycles(b)):
            if main is None and long_ is None:
                continue
            entry = {"cycle": base + t}
            if main is not None:
                f = encode_main(main, ext_scale)
                ext = None
                if main.op in ("CVT", "LDX"):
                    ext = {"kind": f.pop("ext_kind"), "index": f.pop("ext_index")}
                else:
                    f.pop("ext_kind")
                    f.pop("ext_index")
                f.update(op=main.op, cmp=main.fields.get("cmp", "LT"), ext=ext,
                         value=main.dst.name)
                entry["main"] = f
            if long_ is not None:
                f = encode_long(long_)
                f["op"] = long_.op
                f["value"] = long_.dst.name
                entry["long"] = f
            ops.append(entry)
    return ops


def assemble():
    blocks, pin_out = build_program()
    pinned = len({o.dst.pin for b in blocks for o in b.ops if o.dst.pin is not None
                  and not o.dst.pred})
    limit = REGS - pinned - len(find_globals(blocks)) - PRESSURE_MARGIN
    for b in blocks:
        schedule(b, limit, alpha=ALPHA[b.name])
    n_globals, n_temps, peak = allocate(blocks)
    b0, b1, b2 = blocks
    timeline = [(b0, 0)]
    for k in range(TAYLOR_LOOPS):
        timeline.append((b1, b0.length + k * b1.length))
    timeline.append((b2, b0.length + TAYLOR_LOOPS * b1.length))
    program_cycles = b0.length + TAYLOR_LOOPS * b1.length + b2.length

    words, longs, loop_first, loop_last = microwords(blocks, loop=b1)
    ops = operation_list(timeline)
    return {
        "blocks": blocks, "words": words, "longs": longs, "ops": ops, "loop_first": loop_first,
        "loop_last": loop_last, "program_cycles": program_cycles, "pin_out": pin_out,
        "lengths": [b.length for b in blocks], "globals": n_globals, "temps": n_temps,
        "peak": peak,
    }


# Sequencer timing, shared with lv_solve
ISSUE_OFFSET = 3
READ_CYCLES = 4
RECORD_OFFSET = 2
T_ABORT = 16


def t_solve(asm):
    return ISSUE_OFFSET + asm["program_cycles"] + READ_CYCLES + RECORD_OFFSET


def ops():
    # Scheduled operation list, as written by --ops
    return ops_document(assemble())


def ops_document(asm):
    return {
        "format": "lv_solve operation list 1",
        "t_solve": t_solve(asm),
        "t_abort": T_ABORT,
        "issue_offset": ISSUE_OFFSET,
        "program_cycles": asm["program_cycles"],
        "main_latency": MAIN_LATENCY,
        "long_latency": LONG_LATENCY,
        "constants": [{"index": i, "name": n, "bits": f"{f32_bits(v):08x}"}
                      for i, (n, v) in enumerate(CONSTS)],
        "ext_kinds": {k: {"scale": EXT_SCALE[k], "form": EXT_FORMS[k]} for k in EXT_KINDS},
        "result_regs": asm["pin_out"],
        "preds": {"singular": PRED_SINGULAR, "neg_radicand": PRED_NEG_RADICAND,
                  "diverged": PRED_DIVERGED, "nonfinite": PRED_NONFINITE,
                  "ambiguous": PRED_AMBIGUOUS},
        "cycles": asm["ops"],
    }


def pack(fields, values):
    out = 0
    for name, width in fields:
        out = (out << width) | (values[name] & ((1 << width) - 1))
    return out


def write_rom(asm, path):
    params = [("ROM_WORDS", len(asm["words"])), ("ROM_ADDR_W", rom_addr_width(asm["words"])),
              ("ROM_WORD_W", WORD_W), ("LONG_W", LONG_W), ("NOP_RUN_W", NOP_RUN_W),
              ("LONG_WORDS", len(asm["longs"]) + 1), ("LONG_INDEX_W", LONG_INDEX_W),
              ("PROGRAM_CYCLES", asm["program_cycles"]), ("T_SOLVE", t_solve(asm)),
              ("T_ABORT", T_ABORT), ("LOOP_FIRST", asm["loop_first"]),
              ("LOOP_LAST", asm["loop_last"]), ("LOOP_COUNT", TAYLOR_LOOPS),
              ("PRED_SINGULAR", PRED_SINGULAR), ("PRED_NEG_RADICAND", PRED_NEG_RADICAND),
              ("PRED_DIVERGED", PRED_DIVERGED), ("PRED_NONFINITE", PRED_NONFINITE),
              ("PRED_AMBIGUOUS", PRED_AMBIGUOUS), ("CONSTS_N", len(CONSTS))]
    results = [(key.upper(), asm["pin_out"][key]) for key in ("x", "y", "z", "range")]
    title = "// Solver microcode ROM, generated by scripts/lv_asm.py, do not edit"
    with open(path, "w") as fh:
        fh.write(rom_text(title, params, results, CONSTS, asm["words"], asm["longs"]))


def rom_addr_width(words):
    return max(1, (len(words) - 1).bit_length())


def rom_text(title, params, results, consts, words, longs):
    # Parameters, result registers, constants and the two ROM functions
    addr_w = rom_addr_width(words)
    lines = [title, ""]
    for name, value in params:
        lines.append(f"localparam int unsigned {name} = {value};")
    for name, reg in results:
        lines.append(f"localparam logic [FPE_ADDR_W-1:0] RESULT_{name} = {ADDR_W}'d{reg};")
    lines.append("")
    lines.append("localparam logic [CONSTS_N-1:0][31:0] CONSTS = {")
    lines.append(",\n".join(f"  32'h{f32_bits(v):08x}" for _, v in reversed(consts)))
    lines.append("};")
    lines.append("")
    lines.append("function automatic logic [ROM_WORD_W-1:0] rom_word("
                 "input logic [ROM_ADDR_W-1:0] addr);")
    lines.append("  case (addr)")
    digits = (WORD_W + 3) // 4
    for i, w in enumerate(words):
        lines.append(f"    {addr_w}'d{i}: rom_word = {WORD_W}'h{pack(WORD_FIELDS, w):0{digits}x};")
    lines.append("    default: rom_word = '0;")
    lines.append("  endcase")
    lines.append("endfunction")
    lines.append("")
    lines.append("function automatic logic [LONG_W-1:0] long_word("
                 "input logic [LONG_INDEX_W-1:0] index);")
    lines.append("  case (index)")
    digits = (LONG_W + 3) // 4
    for i, w in enumerate(longs, start=1):
        value = pack(LONG_FIELDS, w)
        lines.append(f"    {LONG_INDEX_W}'d{i}: long_word = {LONG_W}'h{value:0{digits}x};")
    lines.append("    default: long_word = '0;")
    lines.append("  endcase")
    lines.append("endfunction")
    return "\n".join(lines) + "\n"


# Bit-exact model of the FPE steps, for the self-check
def run_ops(doc, job):
    import softfloatpy as sf

    def f32(b):
        return sf.Float32.from_bytes((b & 0xFFFFFFFF).to_bytes(4, "big"))

    def raw(x):
        return int.from_bytes(x.to_bytes(), "big")

    def neg(b, flag=1):
        return b ^ 0x80000000 if flag else b

    consts = [int(c["bits"], 16) for c in doc["constants"]]
    regs = [0] * REGS
    preds = [0] * PREDS
    pending = {}
    by_cycle = {e["cycle"]: e for e in doc["cycles"]}
    for t in range(doc["program_cycles"] + 1):
        # Apply the writes due in this cycle before any read
        for kind, where, value in pending.pop(t, []):
            if kind == "r":
                regs[where] = value
            else:
                preds[where] = value
        e = by_cycle.get(t)
        if e is None:
            continue

        # Main operation
        m = e.get("main")
        if m is not None:
            a = neg(regs[m["src_a"]], m["neg_a"])
            b = regs[m["src_b"]]
            c = neg(regs[m["src_c"]], m["neg_c"])
            op = m["op"]
            out = None
            if op == "FMA":
                out = raw(sf.f32_mul_add(f32(a), f32(b), f32(c)))
            elif op == "ADD":
                out = raw(sf.f32_add(f32(a), f32(neg(b, m["neg_c"]))))
            elif op == "MUL":
                out = raw(sf.f32_mul(f32(a), f32(b)))
            elif op == "LDX":
                out = ext_value(m["ext"], job, consts) & 0xFFFFFFFF
            elif op == "CVT":
                x = sf.i32_to_f32(sf.Int32.from_int(ext_value(m["ext"], job, consts)))
                out = raw(sf.f32_mul(x, f32(f32_bits(2.0 ** -m["scale"]))))
            elif op == "CMP":
                if m["cmp"] == "LT":
                    res = sf.f32_lt_quiet(f32(a), f32(b))
                elif m["cmp"] == "LE":
                    res = sf.f32_le_quiet(f32(a), f32(b))
                elif m["cmp"] == "EQ":
                    res = sf.f32_eq(f32(a), f32(b))
                else:
                    res = (a & 0x7F800000) == 0x7F800000
                res = int(bool(res)) | (preds[m["pred"]] if m["sticky"] else 0)
                pending.setdefault(t + MAIN_LATENCY, []).append(("p", m["pred"], res))
            elif op == "SEL":
                out = regs[m["src_a"]] if preds[m["pred"]] else b
            elif op == "ABS":
                out = regs[m["src_a"]] & 0x7FFFFFFF
            elif op == "NEG":
                out = neg(regs[m["src_a"]])
            elif op == "CPYS":
                out = (regs[m["src_a"]] & 0x7FFFFFFF) | (b & 0x80000000)
            elif op == "MOV":
                out = regs[m["src_a"]]
            if out is not None:
                pending.setdefault(t + MAIN_LATENCY, []).append(("r", m["dst"], out))

        # Long operation
        lo = e.get("long")
        if lo is not None:
            a = regs[lo["src_a"]]
            if lo["op"] == "DIV":
                out = raw(sf.f32_div(f32(a), f32(regs[lo["src_b"]])))
            else:
                out = raw(sf.f32_sqrt(f32(a)))
            pending.setdefault(t + LONG_LATENCY, []).append(("r", lo["dst"], out))
    res = {k: regs[r] for k, r in doc["result_regs"].items()}
    res.update({k: preds[p] for k, p in doc["preds"].items()})
    return res


def ext_value(ext, job, consts):
    kind, index = ext["kind"], ext["index"]
    if kind == "NONE":
        return 0
    if kind == "CONST":
        return consts[index]
    if kind == "COUNT":
        return job["count"]
    if kind.startswith("REL_"):
        return job["rel"][index]["XYZ".index(kind[-1])]
    if kind.startswith("REF_"):
        return job["ref"]["XYZ".index(kind[-1])]
    d = job["d"][index]
    if kind == "D":
        return d
    if kind == "D_HI":
        return d & ~0xFF
    return d & 0xFF


# Smallest eigenvalue of a centred moment matrix over its trace, the square of
# the out-of-plane spread relative to the extent
def flatness_of(moments):
    moments = np.asarray(moments, dtype=float)
    trace = float(np.trace(moments))
    if trace <= 0.0:
        return 0.0
    return float(np.linalg.eigvalsh(moments)[0]) / trace


def flatness(points):
    points = np.asarray(points, dtype=float)
    centred = points - points.mean(axis=0)
    return flatness_of(centred.T @ centred)


# Float64 solve of the same algorithm, on the same quantized inputs
def solve_float64(rel, d, count, iterations=TAYLOR_LOOPS + 1):
    s = np.array(rel[1:], dtype=float)
    dv = np.array(d[1:], dtype=float)
    m = float(count)
    w = np.eye(len(dv)) - 1.0 / m
    g = np.column_stack([s, dv])
    h = 0.5 * (np.sum(s * s, axis=1) - dv * dv)
    a = g.T @ w @ g
    b = g.T @ w @ h
    consts = dict(CONSTS)
    result = {"singular": False, "neg_radicand": False, "diverged": False, "ambiguous": False}

    # LDL^T pivots of step 1
    pivots = []
    u = a.copy()
    for k in range(4):
        pivots.append(u[k, k])
        if u[k, k] != 0.0:
            u[k + 1:, k + 1:] -= np.outer(u[k + 1:, k], u[k, k + 1:]) / u[k, k]
    result["singular"] = flatness_of(a[:3, :3]) <= consts["FLAT"]
    if result["singular"]:
        return result
    pb = np.linalg.solve(a[:3, :3], a[:3, 3])
    qa = pb @ pb - 1.0
    scale = a[3, 3] + (qa + 1.0) * np.trace(a[:3, :3])
    square = pivots[3] <= a[3, 3] * consts[TAU_NAME] or pivots[3] <= 2.0 * consts["EPS"] * scale
    floor = a[3, 3] * consts["EPS"] + consts["EPS"] ** 2
    if pivots[3] <= floor:
        # Same floored fourth pivot as the program, so theta stays on the line
        lower = np.eye(4)
        work = a.copy()
        diag = []
        for k in range(4):
            diag.append(work[k, k] if k < 3 else floor)
            for i in range(k + 1, 4):
                lower[i, k] = work[k, i] / work[k, k]
                work[i, i:] -= lower[i, k] * work[k, i:]
        forward = np.linalg.solve(lower, b)
        theta = np.linalg.solve(lower.T, forward / np.array(diag))
    else:
        theta = np.linalg.solve(a, b)

    # Chan step 2
    t = np.where(np.abs(theta) < consts["THETA_MIN"],
                 np.copysign(consts["THETA_MIN"], theta), theta)
    dm = np.diag(1.0 / t)
    wp = dm @ a @ dm / 4.0
    gp = np.vstack([np.eye(3), np.ones(3)])
    sq = np.linalg.solve(gp.T @ wp @ gp, gp.T @ wp @ theta ** 2)
    chan = np.copysign(np.sqrt(np.maximum(sq, 0.0)), theta[:3])

    # Range start on the line theta_xyz - u pb, r = theta_r + u
    qb = theta[:3] @ pb + theta[3]
    mismatch = theta[3] ** 2 - theta[:3] @ theta[:3]
    disc = qb * qb + qa * mismatch
    q = qb + math.copysign(math.sqrt(max(disc, 0.0)), 1.0 if qb == 0.0 else qb)
    with np.errstate(divide="ignore", invalid="ignore"):
        steps = [np.float64(q) / qa, np.float64(-mismatch) / q]
    rho_t = h - s @ theta[:3] - dv * theta[3]
    rho_b = dv - s @ pb
    spread = rho_b @ w @ rho_b
    cross = rho_t @ w @ rho_b
    dist = [abs(spread * step - cross) if theta[3] + step >= 0.0 else math.inf
            for step in steps]
    step = steps[1] if dist[1] < dist[0] else steps[0]
    use = square or np.any(sq < 0.0)
    start = theta[:3] - step * pb if use else chan
    slack = qa * theta[3] ** 2 * consts["EPS"]
    result["neg_radicand"] = bool((disc + slack if use else np.min(sq)) < 0.0)
    result["range_start"] = bool(use)
    noise = consts["ULP"] * scale
    result["ambiguous"] = bool(use and qa + 1.0 >= consts["EPS"]
                               and min(pivots[3], spread) <= noise)

    # Gauss-Newton from the start, with the cost test of every iteration
    p = start.copy()
    cost_prev = math.inf
    for k in range(iterations + 1):
        rv = np.linalg.norm(p - s, axis=1)
        r0 = max(np.linalg.norm(p), 2.0 ** -18)
        e = dv - (rv - np.linalg.norm(p))
        cost_now = e @ w @ e
        if cost_now > consts["MARGIN_REL"] * cost_prev + consts["MARGIN_ABS"]:
            result["diverged"] = True
        cost_prev = cost_now
        if k == iterations:
            break
        jac = (p - s) / rv[:, None] - p / r0
        p = p + np.linalg.solve(jac.T @ w @ jac, jac.T @ w @ e)
    final = start if result["diverged"] else p
    result.update(start=start, fix=final, range=float(np.linalg.norm(final)),
                  cost=float(cost_prev))
    return result


def reference_solve(rel, d, count):
    return solve_float64(rel, d, count).get("fix")


def make_job(rng, spread, n_present=8, width=1000.0):
    speed_q16 = 1500 * 65536
    scale = (speed_q16 * 2 ** 25 + 192000) // 384000
    origin = rng.uniform(-500, 500, 2)
    base = rng.uniform(-40, -5)
    xy = origin + rng.uniform(0, width, (8, 2))
    z = base - rng.uniform(0, spread, 8)
    coords = np.round(np.column_stack([xy, z]) * 4096).astype(np.int64)
    zmin, zmax = base - spread, base
    target = np.array([*(origin + rng.uniform(0.1 * width, 0.9 * width, 2)),
                       rng.uniform(zmin - 5, zmax + 5)])
    present = sorted(rng.choice(8, n_present, replace=False))
    dist = np.linalg.norm(coords / 4096.0 - target, axis=1)
    ref = min(present, key=lambda c: dist[c])
    dt = {c: int(round((dist[c] - dist[ref]) / 1500.0 * 192000 * 4096)) for c in present}
    dq = {c: (dt[c] * scale + 2 ** 31) >> 32 for c in present}
    rel, dd = [], []
    for j in range(SLOTS):
        c = (ref + j) % 8
        if c in present:
            rel.append([int(coords[c][k] - coords[ref][k]) for k in range(3)])
            dd.append(int(dq[c]))
        else:
            rel.append([0, 0, 0])
            dd.append(0)
    job = {"count": len(present), "rel": rel, "d": dd,
           "ref": [int(v) for v in coords[ref]]}
    return job, target


def symmetric_job():
    # Reference and channel 7 on x = 0, three pairs mirrored about it, target on x = 0
    speed_q16 = 1500 * 65536
    scale = (speed_q16 * 2 ** 25 + 192000) // 384000
    metres = [(0, 0, -20), (256, 100, -22), (-256, 100, -22), (256, 250, -30), (-256, 250, -30),
              (256, 380, -24), (-256, 380, -24), (0, 400, -26)]
    coords = np.array(metres, dtype=np.int64) * 4096
    target = np.array([0.0, 60.0, -25.0])
    dist = np.linalg.norm(coords / 4096.0 - target, axis=1)
    dt = [int(round((dist[c] - dist[0]) / 1500.0 * 192000 * 4096)) for c in range(8)]
    rel = [[int(coords[c][k] - coords[0][k]) for k in range(3)] for c in range(SLOTS)]
    dd = [(dt[c] * scale + 2 ** 31) >> 32 for c in range(SLOTS)]
    job = {"count": 8, "rel": rel, "d": dd, "ref": [int(v) for v in coords[0]]}
    return job, target


STATUS_KEYS = ("singular", "neg_radicand", "diverged", "nonfinite", "ambiguous")


def check_one(doc, seed, number, five):
    # One random fix: field 100 m to 1 km across, 2 to 200 m of height spread
    rng = np.random.default_rng([seed, number])
    spread = float(np.exp(rng.uniform(np.log(2.0), np.log(200.0))))
    width = float(rng.uniform(100.0, 1000.0))
    arrivals = 5 if number < five else int(rng.integers(6, 9))
    job, target = make_job(rng, spread, arrivals, width)
    got = run_ops(doc, job)
    pos = np.array([bits_f32(got[key]) for key in ("x", "y", "z")])
    rel = [[v / 4096.0 for v in r] for r in job["rel"]]
    d = [v / 2.0 ** 20 for v in job["d"]]
    ref = np.array(job["ref"]) / 4096.0
    solved = solve_float64(rel, d, job["count"])
    present = [r for j, r in enumerate(rel) if j == 0 or any(r)]
    valid = not got["singular"] and not got["nonfinite"]

    # Keep AMBIGUOUS only beside a fix, as the record does
    flags = [key for key in STATUS_KEYS if got[key] and (valid or key != "ambiguous")]
    fix = solved.get("fix")
    return {"number": number, "arrivals": arrivals, "spread": spread, "width": width,
            "flat": flatness(present), "flags": flags, "valid": valid,
            "to_float64": float(np.linalg.norm(pos - (fix + ref))) if fix is not None else math.inf,
            "to_truth": float(np.linalg.norm(pos - target)),
            "float64_truth": float(np.linalg.norm(fix + ref - target)) if fix is not None else math.inf}


def _check_chunk(args):
    seed, numbers, five = args
    doc = ops()
    return [check_one(doc, seed, number, five) for number in numbers]


def failures(item, limit):
    # Wrong data without a status bit, or a miss inside the solved geometry
    out = []
    inside = item["flat"] >= SOLVED_FLATNESS
    if not item["to_float64"] <= limit and not item["flags"]:
        out.append(f"{item['to_float64'] * 1000:.3f} mm from float64 with no status bit")
    if inside and "singular" in item["flags"]:
        out.append("SINGULAR inside the solved geometry")
    elif inside and not item["to_float64"] <= limit and "ambiguous" not in item["flags"]:
        out.append(f"{item['to_float64'] * 1000:.3f} mm from float64 inside the solved geometry")
    if item["valid"] and not item["flags"] and not item["to_truth"] <= limit:
        out.append(f"VALID {item['to_truth'] * 1000:.3f} mm from the target "
                   f"(float64 {item['float64_truth'] * 1000:.3f} mm)")
    return out


def check(seed, fixes, five, jobs):
    # Random noise-free fixes through the operation list, against float64 and the truth
    import multiprocessing

    limit = 0.005
    chunks = [(seed, list(range(k, min(k + 250, fixes))), five) for k in range(0, fixes, 250)]
    results = []
    failed = 0
    worst = {"float64": 0.0, "truth": 0.0}
    with multiprocessing.Pool(max(1, jobs)) as pool:
        for part in pool.imap(_check_chunk, chunks):
            for item in part:
                results.append(item)
                problems = failures(item, limit)
                failed += bool(problems)
                scope = "inside" if item["flat"] >= SOLVED_FLATNESS else "outside"
                if problems:
                    print(f"check: FAIL fix {item['number']}, {item['arrivals']} arrivals, "
                          f"{item['width']:.0f} m field, {item['spread']:.1f} m spread, "
                          f"flatness {item['flat']:.2e} ({scope}): " + ", ".join(problems),
                          flush=True)
                elif not item["to_float64"] <= limit:
                    print(f"check: flagged fix {item['number']}, {item['arrivals']} arrivals, "
                          f"{item['width']:.0f} m field, {item['spread']:.1f} m spread, "
                          f"flatness {item['flat']:.2e} ({scope}): "
                          f"{item['to_float64'] * 1000:.3f} mm from float64, status "
                          + " ".join(item["flags"]), flush=True)
                elif not item["flags"]:
                    worst["float64"] = max(worst["float64"], item["to_float64"])
                    worst["truth"] = max(worst["truth"], item["to_truth"])
            print(f"check: {len(results)} of {fixes} fixes, worst without status "
                  f"{worst['float64'] * 1000:.3f} mm from float64, "
                  f"{worst['truth'] * 1000:.3f} mm from the target", flush=True)

    # Mirror-symmetric field, whose x terms cancel in Chan's first step
    job, target = symmetric_job()
    got = run_ops(ops(), job)
    pos = np.array([bits_f32(got[key]) for key in ("x", "y", "z")])
    error = float(np.linalg.norm(pos - target))
    flags = [key for key in STATUS_KEYS if got[key]]
    symmetric_ok = error <= limit and not flags
    print(f"check: symmetric field {error * 1000:.3f} mm from the target, flags {flags}"
          + ("" if symmetric_ok else ", FAIL"))
    failed += 0 if symmetric_ok else 1

    # Counts over all fields and over the solved geometry
    five_count = sum(1 for item in results if item["arrivals"] == 5)
    print(f"check: {fixes} fixes, {five_count} with exactly five arrivals")
    for title, group in (("all fields", results),
                         ("inside the solved geometry",
                          [item for item in results if item["flat"] >= SOLVED_FLATNESS])):
        near = sum(1 for item in group if item["to_float64"] <= limit)
        print(f"check: {title}: {near} of {len(group)} within 5 mm of float64, "
              + ", ".join(f"{sum(1 for item in group if key in item['flags'])} {key.upper()}"
                          for key in STATUS_KEYS))
    print(f"{fixes + 1 - failed} passed, {failed} failed")
    return failed == 0


def main():
    parser = argparse.ArgumentParser(description="Assemble the Levee-TDOA solver microcode.")
    parser.add_argument("--rom", help="write the microcode ROM include to this file")
    parser.add_argument("--ops", help="write the scheduled operation list as JSON")
    parser.add_argument("--check", action="store_true",
                        help="run the op list through softfloat against a float64 solve")
    parser.add_argument("--fixes", type=int, default=200, help="random fixes to check")
    parser.add_argument("--five", type=int, default=50, help="fixes with exactly five arrivals")
    parser.add_argument("--jobs", type=int, default=1, help="processes for the check")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    asm = assemble()
    doc = ops_document(asm)
    words = len(asm["words"])
    print(f"lv_asm: {asm['program_cycles']} program cycles (blocks {asm['lengths']}), "
          f"T_SOLVE = {doc['t_solve']}")
    print(f"lv_asm: ROM {words} words x {WORD_W} bits = {words * WORD_W} bits")
    print(f"lv_asm: {asm['globals']} registers hold values across blocks, "
          f"peak {asm['peak']} of {asm['temps']} temporaries")
    if doc["t_solve"] > 2400:
        print("lv_asm: T_SOLVE exceeds 2400 cycles")
        return 1
    if args.rom:
        write_rom(asm, args.rom)
        print(f"lv_asm: wrote {args.rom}")
    if args.ops:
        with open(args.ops, "w") as fh:
            json.dump(doc, fh, indent=1)
        print(f"lv_asm: wrote {args.ops}")
    if args.check:
        return 0 if check(args.seed, args.fixes, args.five, args.jobs) else 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
