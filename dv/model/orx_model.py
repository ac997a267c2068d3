import numpy as np
from scipy.signal import firwin

FS = 921.6e6
DECIM = 4
FULL_SCALE = 32768

# ANTI-ALIAS FILTER
# 66 taps give a group delay of 32.5 full-rate samples. With the decimator
# taking the sample at the retune edge as its newest input, the ORx stream
# then falls on the chain's sub-band grid with a whole-sample loop delay.
LPF_TAPS = 66
LPF_CUTOFF = 110e6


def lowpass(taps=LPF_TAPS, cutoff=LPF_CUTOFF):
    return firwin(taps, cutoff, fs=FS, window=("kaiser", 8.0))


class ObservationReceiver:
    """Behavioural ORx: mixer, low-pass filter, decimation by 4, loop delay,
    gain, noise and a Q1.15 quantizer with an optional clip level.

    retune() tunes it to a sub-band the way the ORx contract states, with the
    mixer phase zero for the sample taken at the retune edge. samples() then
    returns the stream from that edge on, as delivered on the observation
    port.
    """

    def __init__(self, delay=0, gain=1.0, noise_dbfs=-80.0, clip_level=None, seed=0,
                 taps=LPF_TAPS, cutoff=LPF_CUTOFF):
        self.delay = int(delay)
        self.gain = gain
        self.noise_dbfs = noise_dbfs
        self.clip_level = clip_level
        self.rng = np.random.default_rng(seed)
        self.lpf = lowpass(taps, cutoff)
        self.group_delay = (taps - 1) / 2
        self.stop_after = None
        self.tag = None
        self.n_retune = None

    def retune(self, n_retune, freq_word, upper, chain=0, subband=0, gain=None):
        """Tune to the sub-band centred at freq_word (pair NCO word) at full-rate
        sample n_retune of the chain; upper selects e^(-jwn), else e^(+jwn)."""
        self.n_retune = int(n_retune)
        self.omega = 2 * np.pi * (int(freq_word) & 0xFFFFFFFF) / 2.0 ** 32
        self.sign = -1.0 if upper else 1.0
        self.tag = (subband, chain)
        if gain is not None:
            self.gain = gain

    def stop(self, after):
        """Deliver only `after` samples from the retune edge on; None resumes."""
        self.stop_after = after

    def analog(self, pa_out, n_base, count):
        """Complex sub-band samples j = 0..count-1 before the quantizer.

        pa_out[i] is chain sample n_base + i. Sample j has the newest filter
        input at n_retune + 4 (j - delay).
        """
        taps = self.lpf.size
        newest = self.n_retune + DECIM * (np.arange(count) - self.delay)
        first = newest[0] - (taps - 1)
        if first < n_base or newest[-1] >= n_base + len(pa_out):
            raise ValueError("PA output does not cover the ORx window")
        n = np.arange(first, newest[-1] + 1)
        mixed = pa_out[n - n_base] * np.exp(1j * self.sign * self.omega * (n - self.n_retune))
        idx = newest - first
        window = idx[:, None] - np.arange(taps)[None, :]
        return (mixed[window] * self.lpf[None, :]).sum(axis=1)

    def samples(self, pa_out, n_base, count):
        """(I, Q) int64 Q1.15 samples from the retune edge on, with the tag."""
        if self.stop_after is not None:
            count = min(count, self.stop_after)
        if count <= 0:
            empty = np.zeros(0, dtype=np.int64)
            return empty, empty, self.tag
        v = self.analog(pa_out, n_base, count) * self.gain
        sigma = np.sqrt(10 ** (self.noise_dbfs / 10) / 2)
        v = v + sigma * (self.rng.standard_normal(count) + 1j * self.rng.standard_normal(count))
        vi = np.round(v.real * FULL_SCALE)
        vq = np.round(v.imag * FULL_SCALE)
        top = FULL_SCALE - 1 if self.clip_level is None else min(self.clip_level, FULL_SCALE - 1)
        bottom = -FULL_SCALE if self.clip_level is None else -min(self.clip_level, FULL_SCALE)
        vi = np.clip(vi, bottom, top).astype(np.int64)
        vq = np.clip(vq, bottom, top).astype(np.int64)
        return vi, vq, self.tag
