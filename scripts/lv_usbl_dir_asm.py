#!/usr/bin/env python3
# Levee-USBL direction solve microcode assembler

import argparse
import importlib.util
import json
import math
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent


def load_assembler():
    # Take the Levee-TDOA assembler's machinery as a module
    spec = importlib.util.spec_from_file_location("lv_asm", HERE / "lv_asm.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


asm = load_assembler()

SLOTS = 8
CARRIER_RATE = 192000.0

# Predicates that reach the record
PRED_SINGULAR = 0
PRED_CLAMPED = 1
PRED_RESIDUAL = 2
PRED_NONFINITE = 3

# Ext sources: kind, CVT scale and the integer form each one carries
EXT_KINDS = ["NONE", "CONST", "COUNT", "REL_X", "REL_Y", "REL_Z", "FINE", "SPEED", "NCO",
             "PLANAR", "SIDE", "RESIDUAL_LIMIT", "NORM_LIMIT"]
EXT_SCALE = {"NONE": 0, "CONST": 0, "COUNT": 0, "REL_X": 24, "REL_Y": 24, "REL_Z": 24,
             "FINE": 20, "SPEED": 16, "NCO": 32, "PLANAR": 0, "SIDE": 0,
             "RESIDUAL_LIMIT": 0, "NORM_LIMIT": 0}
EXT_FORMS = {
    "NONE": "int32 0",
    "CONST": "binary32 constant CONSTS[index]",
    "COUNT": "int32 job.count",
    "REL_X": "int32 geom.x[bank][ch] - geom.x[bank][ref_ch], ch of slot index, 0 if absent",
    "REL_Y": "int32 geom.y[bank][ch] - geom.y[bank][ref_ch], ch of slot index, 0 if absent",
    "REL_Z": "int32 geom.z[bank][ch] - geom.z[bank][ref_ch], ch of slot index, "
             "0 if absent or planar",
    "FINE": "int32 job.fine[ch], ch of slot index, 0 if absent",
    "SPEED": "int32 SOUND_SPEED of the bank",
    "NCO": "int32 NCO_FWORD",
    "PLANAR": "int32 1 if PLANAR of the bank, else 0",
    "SIDE": "int32 -1 if BELOW of the bank, else 1",
    "RESIDUAL_LIMIT": "binary32 RESIDUAL_LIMIT",
    "NORM_LIMIT": "binary32 NORM_LIMIT",
}
CONSTS = [("ONE", 1.0), ("FLAT", 2.0 ** -19), ("RATE", CARRIER_RATE), ("INF", math.inf)]
CONST_INDEX = {name: i for i, (name, _) in enumerate(CONSTS)}

# Sequencer timing, shared with lv_solve
ISSUE_OFFSET = asm.ISSUE_OFFSET
READ_CYCLES = asm.READ_CYCLES
RECORD_OFFSET = asm.RECORD_OFFSET
T_ABORT = asm.T_ABORT
T_DIR_MAX = 1000
PRESSURE_MARGIN = 3
ALPHA = 0.0
REFINE_PASSES = 3


def pair_sum(blk, values, name):
    while len(values) > 1:
        values = [blk.add(values[k], values[k + 1], name=name) if k + 1 < len(values)
                  else values[k] for k in range(0, len(values), 2)]
    return values[0]


def misfit(blk, c, e, x, name):
    acc = blk.fma(c[0], x[0], e, neg_a=True, name=name)
    acc = blk.fma(c[1], x[1], acc, neg_a=True, name=name)
    return blk.fma(c[2], x[2], acc, neg_a=True, name=name)


def centred_normal(blk, rows, count, inv_m, one, zero):
    # Centre the rows on the mean of the elements that take part before any
    # product, so N and g are rounded against their own trace. A row that is
    # all zero is either absent or an element that takes part at the
    # reference's place with F = 0 (the reference itself), and there are
    # m - k of the latter, k being the rows with any nonzero entry.
    weights = []
    for row in rows:
        size = blk.fma(row[2], row[2], blk.fma(row[1], row[1], blk.fma(
            row[0], row[0], blk.mul(row["r"], row["r"], name="row_size"), name="row_size"),
            name="row_size"), name="row_size")
        present = blk.cmp("LT", zero, size, name="row_present")
        row["w"] = blk.sel(present, one, zero, name="row_weight")
        # Hold each test until the weight two rows back is out, so that at most
        # two row predicates are live beside the mode
        if len(weights) >= 2:
            present.producer.after.append(weights[-2].producer)
        weights.append(row["w"])
    zero_rows = blk.sub(count, pair_sum(blk, weights, "rows"), name="zero_rows")
    mean = [blk.mul(pair_sum(blk, [row[k] for row in rows], "col"), inv_m, name="mean")
            for k in (0, 1, 2, "r")]
    for row in rows:
        row["c"] = [blk.fma(mean[k], row["w"], row[k], neg_a=True, name="centred")
                    for k in range(3)]
        row["rc"] = blk.fma(mean[3], row["w"], row["r"], neg_a=True, name="centred_r")
    # Squared distance of the reference from the mean, which scales the rounding of the inputs
    offset = blk.fma(mean[2], mean[2], blk.fma(mean[1], mean[1], blk.mul(mean[0], mean[0])),
                     name="offset")

    # The zero rows are at minus the mean, with range difference minus its mean
    lead = [blk.mul(zero_rows, mean[k], name="zero_lead") for k in range(3)]
    normal = {}
    for k in range(3):
        for l in range(k, 3):
            acc = blk.mul(lead[k], mean[l], name="nrm")
            for row in rows:
                acc = blk.fma(row["c"][k], row["c"][l], acc, name="nrm")
            normal[k, l] = normal[l, k] = acc
    rhs = []
    for k in range(3):
        acc = blk.mul(lead[k], mean[3], name="rhs")
        for row in rows:
            acc = blk.fma(row["c"][k], row["rc"], acc, name="rhs")
        rhs.append(acc)
    zero_row = [blk.unary("NEG", mean[k], name="zero_row") for k in (0, 1, 2, 3)]
    return normal, rhs, {"zero_row": zero_row, "lead": lead, "offset": offset}


def centred_pull(blk, rows, x, centre):
    # Centred J^T d for the misfit d of x, the zero rows included
    zero_row, lead = centre["zero_row"], centre["lead"]
    for row in rows:
        row["d"] = misfit(blk, row["c"], row["rc"], x, "misfit")
    zero_misfit = misfit(blk, zero_row[:3], zero_row[3], x, "zero_misfit")
    pull = []
    for k in range(3):
        terms = [blk.mul(row["c"][k], row["d"], name="pull") for row in rows]
        terms.append(blk.mul(lead[k], zero_misfit, neg_a=True, name="pull"))
        pull.append(pair_sum(blk, terms, "pull"))
    return pull


def build_program(passes=REFINE_PASSES):
    pins = asm.Regs()
    pin_out = {k: pins.take() for k in ("ux", "uy", "uz", "rho")}
    blk = asm.Block("dir", CONST_INDEX)

    # Mode, constants and scalars
    one = blk.const("ONE", name="one")
    flat = blk.const("FLAT", name="flat")
    zero = blk.cvt("NONE", name="zero")
    planar_flag = blk.cvt("PLANAR", name="planar_flag")
    planar = blk.cmp("LT", zero, planar_flag, name="planar")
    count = blk.cvt("COUNT", name="count")
    inv_m = blk.div(one, count, name="inv_m")

    # Wavelength from the sound speed and the carrier
    speed = blk.cvt("SPEED", name="speed")
    cycles_per_sample = blk.cvt("NCO", name="nco")
    carrier = blk.mul(cycles_per_sample, blk.const("RATE"), name="carrier")
    wavelength = blk.div(speed, carrier, name="lambda")

    # Element rows relative to the reference, absent rows zero
    rows = []
    for j in range(1, SLOTS):
        fine = blk.cvt("FINE", j, name=f"fine{j}")
        rows.append({0: blk.cvt("REL_X", j, name=f"bx{j}"), 1: blk.cvt("REL_Y", j, name=f"by{j}"),
                     2: blk.cvt("REL_Z", j, name=f"bz{j}"),
                     "r": blk.mul(wavelength, fine, name=f"r{j}")})
    normal, rhs, centre = centred_normal(blk, rows, count, inv_m, one, zero)

    # Flatness test, the 2x2 form in planar mode where every z is 0
    diag, minor01, scaled_det, _ = asm.flat_minors(blk, normal, flat, extra=centre["offset"])
    third = blk.sel(planar, one, scaled_det, name="flat_third")
    singular = blk.cmp("LE", diag[0], zero, pin=PRED_SINGULAR, name="singular")
    singular = blk.cmp("LE", minor01, zero, sticky_on=singular, name="singular")
    blk.cmp("LE", third, zero, sticky_on=singular, name="singular")

    # Solve N x = g, so v = -x
    mult, upper, inv_piv = asm.ldl_factor(blk, normal, 3, one)
    spatial = asm.ldl_solve(blk, rhs, mult, upper, inv_piv, n=3)
    flat_xy = asm.ldl_solve(blk, rhs[:2], mult, upper, inv_piv, n=2)
    solution = [blk.sel(planar, flat_xy[0], spatial[0], name="x"),
                blk.sel(planar, flat_xy[1], spatial[1], name="x"),
                blk.sel(planar, zero, spatial[2], name="x")]

    # Refine x against the rows. N and g are rounded to about 2**-24 of the
    # trace, which moves x by about 2**-24 / f on a set of flatness f, and
    # every pass multiplies that error by the same factor again.
    for _ in range(passes):
        pull = centred_pull(blk, rows, solution, centre)
        step3 = asm.ldl_solve(blk, pull, mult, upper, inv_piv, n=3)
        step2 = asm.ldl_solve(blk, pull[:2], mult, upper, inv_piv, n=2)
        solution = [blk.add(solution[0], blk.sel(planar, step2[0], step3[0]), name="x"),
                    blk.add(solution[1], blk.sel(planar, step2[1], step3[1]), name="x"),
                    blk.add(solution[2], blk.sel(planar, zero, step3[2]), name="x")]
    spatial = solution
    flat_xy = solution[:2]

    # 3D mode: normalize v
    norm_sq = blk.fma(spatial[2], spatial[2],
                      blk.fma(spatial[1], spatial[1], blk.mul(spatial[0], spatial[0])),
                      name="norm_sq")
    norm = blk.sqrt(norm_sq, name="norm")
    inv_norm = blk.div(one, norm, name="inv_norm")
    unit3 = [blk.mul(spatial[k], inv_norm, neg_a=True, name="u3") for k in range(3)]

    # Planar mode: complete u_z on the side of the bank
    ux2 = blk.unary("NEG", flat_xy[0], name="ux2")
    uy2 = blk.unary("NEG", flat_xy[1], name="uy2")
    radicand = blk.fma(ux2, ux2, blk.fma(uy2, uy2, one, neg_a=True), neg_a=True, name="radicand")
    clamped_test = blk.sel(planar, radicand, zero, name="clamped_test")
    negative = blk.cmp("LT", clamped_test, zero, pin=PRED_CLAMPED, name="clamped")
    root = blk.sqrt(blk.sel(negative, zero, radicand, name="radicand_floor"), name="root")
    uz2 = blk.unary("CPYS", root, blk.cvt("SIDE", name="side"), name="uz2")

    # Direction of the mode
    ux = blk.sel(planar, ux2, unit3[0], name="ux")
    uy = blk.sel(planar, uy2, unit3[1], name="uy")
    uz = blk.sel(planar, uz2, unit3[2], name="uz")

    # Residual of every row against the plane wave, in metres
    for row in rows:
        acc = blk.fma(row[0], ux, row["r"], name="fit")
        acc = blk.fma(row[1], uy, acc, name="fit")
        row["e"] = blk.fma(row[2], uz, acc, name="fit")
    sum_e = asm.col_sums(blk, rows, ["e"])["e"]
    spread = asm.cost(blk, rows, "e", sum_e, inv_m, name="spread")
    below = blk.cmp("LT", spread, zero, name="spread_negative")
    spread = blk.sel(below, zero, spread, name="spread_floor")
    rms = blk.sqrt(blk.mul(spread, inv_m, name="mean_square"), name="rms")
    rho = blk.div(rms, wavelength, name="rho_cycles")

    # Fit tests, the norm in 3D mode only
    residual_limit = blk.ldx("RESIDUAL_LIMIT")
    norm_limit = blk.ldx("NORM_LIMIT")
    excess = blk.unary("ABS", blk.sub(norm, one, name="norm_excess"), name="norm_excess")
    never = blk.unary("NEG", blk.const("INF"), name="never")
    norm_test = blk.sel(planar, never, excess, name="norm_test")
    residual = blk.cmp("LT", residual_limit, rho, pin=PRED_RESIDUAL, name="residual")
    blk.cmp("LT", norm_limit, norm_test, sticky_on=residual, name="residual")

    # Record values
    nonfinite = None
    for key, value in (("ux", ux), ("uy", uy), ("uz", uz), ("rho", rho)):
        out = blk.unary("MOV", value, name=key, pin=pin_out[key])
        if nonfinite is None:
            nonfinite = blk.cmp("NONFINITE", out, pin=PRED_NONFINITE, name="nonfinite")
        else:
            nonfinite = blk.cmp("NONFINITE", out, sticky_on=nonfinite, name="nonfinite")
    return [blk], pin_out


def assemble(passes=REFINE_PASSES):
    blocks, pin_out = build_program(passes)
    pinned = len({o.dst.pin for b in blocks for o in b.ops if o.dst.pin is not None
                  and not o.dst.pred})
    limit = asm.REGS - pinned - len(asm.find_globals(blocks)) - PRESSURE_MARGIN
    for b in blocks:
        asm.schedule(b, limit, alpha=ALPHA)
    n_globals, n_temps, peak = asm.allocate(blocks)
    program_cycles = sum(b.length for b in blocks)
    words, longs, _, _ = asm.microwords(blocks, ext_kinds=EXT_KINDS, ext_scale=EXT_SCALE)
    ops = asm.operation_list([(blocks[0], 0)], ext_scale=EXT_SCALE)
    return {"blocks": blocks, "words": words, "longs": longs, "ops": ops,
            "program_cycles": program_cycles, "pin_out": pin_out, "globals": n_globals,
            "temps": n_temps, "peak": peak}


def t_dir(assembled):
    return ISSUE_OFFSET + assembled["program_cycles"] + READ_CYCLES + RECORD_OFFSET


def ops_document(assembled):
    return {
        "format": "lv_usbl_dir operation list 1",
        "t_dir": t_dir(assembled),
        "t_abort": T_ABORT,
        "issue_offset": ISSUE_OFFSET,
        "program_cycles": assembled["program_cycles"],
        "main_latency": asm.MAIN_LATENCY,
        "long_latency": asm.LONG_LATENCY,
        "constants": [{"index": i, "name": n, "bits": f"{asm.f32_bits(v):08x}"}
                      for i, (n, v) in enumerate(CONSTS)],
        "ext_kinds": {k: {"scale": EXT_SCALE[k], "form": EXT_FORMS[k]} for k in EXT_KINDS},
        "result_regs": assembled["pin_out"],
        "preds": {"singular": PRED_SINGULAR, "clamped": PRED_CLAMPED,
                  "residual": PRED_RESIDUAL, "nonfinite": PRED_NONFINITE},
        "cycles": assembled["ops"],
    }


def ops(passes=REFINE_PASSES):
    # Scheduled operation list, as written by --ops
    return ops_document(assemble(passes))


def write_rom(assembled, path):
    words, longs = assembled["words"], assembled["longs"]
    params = [("ROM_WORDS", len(words)), ("ROM_ADDR_W", asm.rom_addr_width(words)),
              ("ROM_WORD_W", asm.WORD_W), ("LONG_W", asm.LONG_W), ("NOP_RUN_W", asm.NOP_RUN_W),
              ("LONG_WORDS", len(longs) + 1), ("LONG_INDEX_W", asm.LONG_INDEX_W),
              ("PROGRAM_CYCLES", assembled["program_cycles"]), ("T_DIR", t_dir(assembled)),
              ("T_ABORT", T_ABORT), ("PRED_SINGULAR", PRED_SINGULAR),
              ("PRED_CLAMPED", PRED_CLAMPED), ("PRED_RESIDUAL", PRED_RESIDUAL),
              ("PRED_NONFINITE", PRED_NONFINITE), ("CONSTS_N", len(CONSTS))]
    results = [(key.upper(), assembled["pin_out"][key]) for key in ("ux", "uy", "uz", "rho")]
    title = ("// Direction solve microcode ROM, generated by scripts/lv_usbl_dir_asm.py, "
             "do not edit")
    with open(path, "w") as fh:
        fh.write(asm.rom_text(title, params, results, CONSTS, words, longs))


def main():
    parser = argparse.ArgumentParser(description="Assemble the Levee-USBL direction solve.")
    parser.add_argument("--rom", help="write the microcode ROM include to this file")
    parser.add_argument("--ops", help="write the scheduled operation list as JSON")
    args = parser.parse_args()
    assembled = assemble()
    doc = ops_document(assembled)
    words = len(assembled["words"])
    print(f"lv_usbl_dir_asm: {assembled['program_cycles']} program cycles, T_DIR = {doc['t_dir']}")
    print(f"lv_usbl_dir_asm: ROM {words} words x {asm.WORD_W} bits, "
          f"{len(assembled['longs'])} long operations")
    print(f"lv_usbl_dir_asm: peak {assembled['peak']} of {assembled['temps']} temporaries")
    if doc["t_dir"] > T_DIR_MAX:
        print(f"lv_usbl_dir_asm: T_DIR exceeds {T_DIR_MAX} cycles")
        return 1
    if args.rom:
        write_rom(assembled, args.rom)
        print(f"lv_usbl_dir_asm: wrote {args.rom}")
    if args.ops:
        with open(args.ops, "w") as fh:
            json.dump(doc, fh, indent=1)
        print(f"lv_usbl_dir_asm: wrote {args.ops}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
