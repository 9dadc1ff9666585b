import numpy as np

# Half-band decimator taps as doc/rx_interface/ddc.rst lists them (section
# Filters), integers over 2^18 with the centre tap at one half.
SCALE = 1 << 18
H1_TAPS = [2005, 0, -14070, 0, 77601, 131072, 77601, 0, -14070, 0, 2005]
H2_TAPS = [-178, 0, 1001, 0, -3384, 0, 9017, 0, -22407, 0, 81487, 131072,
           81487, 0, -22407, 0, 9017, 0, -3384, 0, 1001, 0, -178]

# Output error of a stream sample against the double-precision chain, in LSB
# per I or Q (section Precision): ROUND + g (INTERNAL + NCO x A_j), g = gain / 32768.
STREAM_ROUND = 0.5
STREAM_INTERNAL = 0.0905
STREAM_NCO = 1.9 / 65536
CHAIN_HALF_LENGTH = 27  # ADC samples


def h1():
    return np.asarray(H1_TAPS, dtype=np.float64) / SCALE


def h2():
    return np.asarray(H2_TAPS, dtype=np.float64) / SCALE
