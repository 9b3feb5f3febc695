"""Carrier phase of a correlation sample, bit for bit as the Levee-USBL
datapath specification gives it in the section Carrier phase."""

import math

ACC_W = 35
TURN_W = 16
ANGLE_W = 20
STEPS = 16
NORM_W = 24

ATAN = [int(math.floor(math.atan(2.0**-i) / (2.0 * math.pi) * 2**ANGLE_W + 0.5)) for i in range(STEPS)]


def specified_phase(i, q):
    """Phase of I and Q in turns of 2**-16."""
    if i == 0 and q == 0:
        return 0
    folded = (i if i >= 0 else -i - 1) | (q if q >= 0 else -q - 1)
    shift = (ACC_W - 1) - folded.bit_length()
    x = (i << shift) >> (ACC_W - NORM_W)
    y = (q << shift) >> (ACC_W - NORM_W)
    z = 1 << (ANGLE_W - TURN_W - 1)
    if x < 0:
        x, y, z = -x, -y, z + (1 << (ANGLE_W - 1))
    for step in range(STEPS):
        if y < 0:
            x, y, z = x - (y >> step), y + (x >> step), z - ATAN[step]
        else:
            x, y, z = x + (y >> step), y - (x >> step), z + ATAN[step]
    return (z % (1 << ANGLE_W)) >> (ANGLE_W - TURN_W)
