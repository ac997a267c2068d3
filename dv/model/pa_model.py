import numpy as np

import aclr as aclr_meas

FS = 921.6e6
ORDERS = (1, 3, 5, 7)
DEPTH = 3

# BASE COEFFICIENTS
# a[k][d] for input normalized to the drive level, which is near the carrier
# peak. The gain first compresses and then partly recovers toward the peak,
# as in a Doherty stage, and the memory is mild.
BASE = {
    1: [1.0, -0.05 + 0.03j, 0.012 - 0.006j],
    3: [-0.0943 - 0.0333j, -0.0219 + 0.0120j, -0.008],
    5: [0.0900 - 0.0435j, 0.0276 + 0.0117j, 0.008],
    7: [-0.0219 - 0.0120j, -0.0075, -0.002],
}


def delayed(x, d):
    if d == 0:
        return x
    return np.concatenate([np.zeros(d, dtype=x.dtype), x[:-d]])


class MemoryPolynomialPA:
    """y[n] = sum over k, d of a[k][d] abs(v[n-d])^(k-1) x[n-d], v = x / drive.

    x and y are complex with full scale 1.0 per component. scale_to_aclr
    scales the odd-order coefficients together for a target first-adjacent
    ACLR, so the compression at the drive level grows with the scale.
    """

    def __init__(self, coeffs=None, drive=0.5, scale=1.0):
        self.base = BASE if coeffs is None else coeffs
        self.drive = float(drive)
        self.set_scale(scale)

    def set_scale(self, scale):
        self.scale = float(scale)
        self.coeffs = {k: np.asarray(self.base[k], dtype=np.complex128) * (1.0 if k == 1 else scale)
                       for k in ORDERS}

    def __call__(self, x):
        x = np.asarray(x, dtype=np.complex128)
        mag2 = np.abs(x / self.drive) ** 2
        y = np.zeros_like(x)
        for k in ORDERS:
            term = mag2 ** ((k - 1) // 2) * x
            for d, a in enumerate(self.coeffs[k]):
                if a != 0:
                    y += a * delayed(term, d)
        return y

    def small_signal_gain(self, freq, x):
        """Average gain seen by a small added signal at freq (Hz), with x present.

        A perturbation of abs(v)^(k-1) x along a small uncorrelated signal has
        the mean gain (k + 1) / 2 E[abs(v)^(k-1)]; the conjugate part averages
        out for a circular carrier.
        """
        mag2 = np.abs(np.asarray(x) / self.drive) ** 2
        gain = 0j
        for k in ORDERS:
            weight = (k + 1) / 2 * np.mean(mag2 ** ((k - 1) // 2))
            for d, a in enumerate(self.coeffs[k]):
                gain += weight * a * np.exp(-2j * np.pi * freq * d / FS)
        return gain

    def first_adjacent(self, x):
        r = aclr_meas.aclr(self(x))
        p = 0.5 * (10 ** (r["L3"] / 10) + 10 ** (r["U3"] / 10))
        return 10 * np.log10(p)

    def compression_db(self, level):
        """Gain change of the memoryless response at input magnitude `level`."""
        v2 = (level / self.drive) ** 2
        g = sum(self.coeffs[k].sum() * v2 ** ((k - 1) // 2) for k in ORDERS)
        return 20 * np.log10(abs(g) / abs(self.coeffs[1].sum()))

    def scale_to_aclr(self, x, target_dbc=-30.0, tol=0.01):
        """Scale the nonlinearity so that the mean first-adjacent ACLR of the PA
        output for input x is target_dbc. Returns the scale."""
        lo, hi = np.log(1e-4), np.log(1e2)
        for _ in range(80):
            mid = 0.5 * (lo + hi)
            self.set_scale(np.exp(mid))
            level = self.first_adjacent(x)
            if abs(level - target_dbc) < tol:
                break
            if level > target_dbc:
                hi = mid
            else:
                lo = mid
        return self.scale
