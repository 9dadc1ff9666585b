import numpy as np

# PRACH decimation taps as doc/rx_interface/prach.rst lists them (section
# Filters), integers over 2^18. The h6 list holds the centre tap h6[0] and
# then h6[1] to h6[49]; the other side is its mirror image.
SCALE = 1 << 18
HB_TAPS = [1536, 0, -12800, 0, 76800, 131072, 76800, 0, -12800, 0, 1536]
H6_HALF = [42932, 41039, 35848, 27739, 18255, 9027, 943, -4916, -8296, -8710,
           -7014, -4194, -877, 2015, 4125, 4627, 3963, 2584, 775, -921, -2351,
           -2736, -2444, -1691, -649, 379, 1363, 1634, 1513, 1100, 509, -92,
           -764, -933, -904, -677, -376, -38, 389, 498, 493, 393, 240, 90, -197,
           -237, -287, -228, -224, -179]
H6_TAPS = H6_HALF[:0:-1] + H6_HALF

# Capture sample error against the double-precision chain, LSB per I or Q
# (section Reference model): ROUND + INTERNAL + NCO x A.
CAPTURE_ROUND = 0.5
CAPTURE_INTERNAL_LONG = 0.3594  # formats 0 to 3, through h6
CAPTURE_INTERNAL_SHORT = 0.0790  # format 4, at the second half-band
CAPTURE_NCO = 1.9 / 65536
CHAIN_HALF_LONG = 211  # stream samples
CHAIN_HALF_SHORT = 15


def hb():
    return np.asarray(HB_TAPS, dtype=np.float64) / SCALE


def h6():
    return np.asarray(H6_TAPS, dtype=np.float64) / SCALE
