"""Unwrap arithmetic of the Levee-USBL datapath specification, section Unwrap."""

MAX_CH = 8
PHASE_BITS = 20
FINE_BITS = 32


def wrap(value, bits):
    """Value modulo 2**bits as a two's-complement integer."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def unwrap(job, fword, cable, trim, elem_mask, margin_limit, n_ch=MAX_CH):
    """Return (mask, count, fine, margin) for one job.

    job holds ref_ch, mask (arrival mask), dt (signed Q20.12) and theta
    (unsigned 16-bit turns) per element. cable holds CABLE_DELAY, trim the
    signed PHASE_TRIM and elem_mask the element mask of the job's bank.
    """
    ref = job["ref_ch"]
    turn = 1 << PHASE_BITS

    psi = []
    for i in range(n_ch):
        cable_term = ((cable[i] * fword + (1 << 23)) >> 24) % turn
        psi.append((job["theta"][i] * 16 + cable_term + trim[i] * 16) % turn)

    mask = 0
    for i in range(n_ch):
        if (job["mask"] >> i) & 1 and (elem_mask >> i) & 1:
            mask |= 1 << i
    count = bin(mask).count("1")

    fine = [0] * MAX_CH
    margin = False
    for i in range(n_ch):
        coarse = wrap((job["dt"][i] * fword + (1 << 23)) >> 24, FINE_BITS)
        measured = (psi[ref] - psi[i]) % turn
        error = wrap(measured - coarse, PHASE_BITS)
        if (mask >> i) & 1 and i != ref:
            fine[i] = wrap(coarse + error, FINE_BITS)
            if abs(error) > margin_limit * 16:
                margin = True
    return mask, count, fine, margin
