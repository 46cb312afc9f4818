"""NumPy reference of the FDMT: track sums and the integer recursion."""

import math

import numpy as np

CONFIGS = {
    "small": (64, 128),
    "full": (1024, 2048),
}
BAND_MHZ = (1200.0, 1600.0)
ONCHIP_LAST = (4, 3, 3)
FRAC_BITS = 20
NORM_SIGMA = 3.75
CODE_SIGMA = 3
WORD_LIMIT = 1 << 15


class Geometry:
    """Rows, delay split and number formats of one configuration."""

    def __init__(self, config):
        self.channels, self.delays = CONFIGS[config]
        self.iterations = int(math.log2(self.channels))
        self.ratio = {}
        df = (BAND_MHZ[1] - BAND_MHZ[0]) / self.channels
        for i in range(1, self.iterations + 1):
            for s in range(self.channels >> i):
                f_a = BAND_MHZ[0] + s * 2**i * df
                f_m = f_a + 2**(i - 1) * df
                f_b = f_a + 2**i * df
                frac = (f_a**-2 - f_m**-2) / (f_a**-2 - f_b**-2)
                self.ratio[i, s] = math.floor(frac * 2**FRAC_BITS + 0.5)
        self.rows = [self._rows(p) for p in range(3)]
        self.formats = [self._formats(p) for p in range(3)]

    def split(self, i, s, d):
        """Delay of the low half for delay d (scalar or array)."""
        return (d * self.ratio[i, s] + 2**(FRAC_BITS - 1)) >> FRAC_BITS

    def _rows(self, pas):
        top = self.iterations
        rows = {(top, 0): (0 if pas == 0 else self.delays // 2,
                           self.delays - 1)}
        for i in range(top, 0, -1):
            for s in range(self.channels >> i):
                a, b = rows[i, s]
                lo_a, lo_b = self.split(i, s, a), self.split(i, s, b)
                rows[i - 1, 2 * s] = (lo_a, lo_b)
                rows[i - 1, 2 * s + 1] = (a - lo_a, b - lo_b)
        return rows

    def terms(self, pas, i, s):
        """Number of input samples summed by each row of a sub-band."""
        a, b = self.rows[pas][i, s]
        d = np.arange(a, b + 1)
        if i == 0:
            return d + 1
        lo = self.split(i, s, d)
        low = self.terms(pas, i - 1, 2 * s)
        high = self.terms(pas, i - 1, 2 * s + 1)
        return (low[lo - self.rows[pas][i - 1, 2 * s][0]] +
                high[d - lo - self.rows[pas][i - 1, 2 * s + 1][0]])

    def lags(self, pas, i, s):
        """Lag window (Lmin, Lmax) of each high row of sub-band s."""
        a, b = self.rows[pas][i, s]
        first, last = self.rows[pas][i - 1, 2 * s + 1]
        lmin = [None] * (last - first + 1)
        lmax = [None] * (last - first + 1)
        for d in range(a, b + 1):
            lo = self.split(i, s, d)
            r = d - lo - first
            lmin[r] = lo if lmin[r] is None else min(lmin[r], lo)
            lmax[r] = lo if lmax[r] is None else max(lmax[r], lo)
        return lmin, lmax

    def _formats(self, pas):
        """Word scale, shift and code scale per iteration, and both bounds."""
        top = self.iterations
        scale = [0] * (top + 1)
        shift = [0] * (top + 1)
        code = [0] * (top + 1)
        grow = [0] * (top + 1)
        worst = [0] * (top + 1)
        linear = [0] * (top + 1)
        for i in range(ONCHIP_LAST[pas] + 1, top + 1):
            s_in = scale[i - 1]
            high = np.concatenate([self.terms(pas, i - 1, 2 * s + 1)
                                   for s in range(self.channels >> i)])
            level = math.log2(NORM_SIGMA * math.sqrt(high.mean()) /
                              (CODE_SIGMA * 2**s_in))
            code[i] = max(0, math.floor(level + 0.5))
            peak = (128 * int(high.max()) + grow[i - 1]) >> s_in
            _, err = encode(np.array([peak]), code[i])
            up = 0 if peak >= 2016 * 2**code[i] else int(err[0])
            peak_all = 128 * max(int(self.terms(pas, i, s).max())
                                 for s in range(self.channels >> i))
            for k in (0, 1):
                rnd = 2**(s_in + k - 1) if k else 0
                total = 2 * grow[i - 1] + up * 2**s_in + rnd
                if (peak_all + total) >> (s_in + k) < WORD_LIMIT:
                    break
            scale[i] = s_in + k
            shift[i] = k
            grow[i] = total
            worst[i] = 2 * worst[i - 1] + int(err[0]) * 2**s_in + rnd
            linear[i] = 2 * linear[i - 1] + (2**code[i] // 2) * 2**s_in + rnd
        return {"scale": scale, "shift": shift, "code": code,
                "worst": worst[top], "linear": linear[top]}


def encode(y, g):
    """Companded byte of each word, and the largest error of its code."""
    y = np.asarray(y, dtype=np.int64)
    mag = np.abs(y)
    exp = np.full(mag.shape, 7, dtype=np.int64)
    q_sel = np.full(mag.shape, 31, dtype=np.int64)
    done = np.zeros(mag.shape, dtype=bool)
    for e in range(1, 8):
        sh = g + e - 1
        q = (mag + ((1 << sh) >> 1)) >> sh
        tie = (mag & ((1 << sh) - 1)) == ((1 << sh) >> 1)
        q = np.where(tie & (sh > 0), q & ~1, q)
        take = ~done & (q < 32)
        exp[take] = e
        q_sel[take] = q[take]
        done |= take
    small = (exp == 1) & (q_sel < 16)
    exp[small] = 0
    mant = np.where(exp == 0, q_sel, q_sel - 16)
    sign = ((y < 0) & ((exp > 0) | (mant > 0))).astype(np.int64)
    byte = (sign << 7) | (exp << 4) | mant
    half = (1 << (g + np.maximum(exp, 1) - 1)) >> 1
    err = np.where(done, half, mag - (1984 << g))
    return byte, err


def decode(byte, g):
    byte = np.asarray(byte, dtype=np.int64)
    mant = byte & 15
    exp = (byte >> 4) & 7
    mag = np.where(exp == 0, mant, (16 + mant) << np.maximum(exp - 1, 0))
    return np.where(byte >> 7 == 1, -mag, mag) << g


def delay_rows(rows, lag):
    """Row k delayed in time by lag[k] samples, zero before the start."""
    t = np.arange(rows.shape[1])[None, :] - lag[:, None]
    out = np.take_along_axis(rows, np.maximum(t, 0), axis=1)
    return np.where(t >= 0, out, 0)


def fdmt(geo, x, pas, rounding=True):
    """Last-iteration rows of one pass, with their rounding bounds.

    Returns a dictionary: "rows" holds the output words scaled back to input
    units, "exact" the exact sums, "bound" the bound from the stored codes,
    "bound_exact" the bound from the exact sums alone, and "linear" whether
    every stored code stayed in the linear range.
    """
    fmt = geo.formats[pas]
    x = np.asarray(x, dtype=np.int64)
    zeros = np.zeros(x.shape[1], dtype=np.int64)
    level = []
    for c in range(geo.channels):
        a, b = geo.rows[pas][0, c]
        sums = []
        acc = zeros
        for m in range(b + 1):
            acc = acc + delay_rows(x[c:c + 1], np.array([m]))[0]
            if m >= a:
                sums.append(acc)
        sums = np.array(sums)
        level.append((sums, sums, 0 * sums, 0 * sums))
    linear = True
    for i in range(1, geo.iterations + 1):
        off = rounding and i > ONCHIP_LAST[pas]
        s_in = fmt["scale"][i - 1]
        k = fmt["shift"][i] if off else 0
        g = fmt["code"][i]
        nxt = []
        for s in range(geo.channels >> i):
            a, b = geo.rows[pas][i, s]
            d = np.arange(a, b + 1)
            lo = geo.split(i, s, d)
            lo_idx = lo - geo.rows[pas][i - 1, 2 * s][0]
            hi_idx = d - lo - geo.rows[pas][i - 1, 2 * s + 1][0]
            low = [part[lo_idx] for part in level[2 * s]]
            high = [part[hi_idx] for part in level[2 * s + 1]]
            word, exact, err, err_exact = high
            if off:
                byte, err_code = encode(word, g)
                linear &= bool((((byte >> 4) & 7) <= 1).all())
                word = decode(byte, g)
                err = err + err_code * 2**s_in
                peak = (np.abs(exact) + err_exact) >> s_in
                err_exact = err_exact + encode(peak, g)[1] * 2**s_in
            total = low[0] + delay_rows(word, lo)
            if k:
                total = (total + 1) >> 1
            rnd = 2**(s_in + k - 1) if k else 0
            nxt.append((total, low[1] + delay_rows(exact, lo),
                        low[2] + delay_rows(err, lo) + rnd,
                        low[3] + delay_rows(err_exact, lo) + rnd))
            if off:
                assert np.abs(total).max() < WORD_LIMIT
        level = nxt
    rows, exact, err, err_exact = level[0]
    scale = fmt["scale"][geo.iterations] if rounding else 0
    return {"rows": rows * 2**scale, "exact": exact, "bound": err,
            "bound_exact": err_exact, "linear": linear}


def track(geo, d, i=None, s=0, offset=0):
    """(channel, offset, last row) of every channel on the track of row d."""
    if i is None:
        i = geo.iterations
    if i == 0:
        return [(s, offset, d)]
    lo = geo.split(i, s, d)
    return (track(geo, lo, i - 1, 2 * s, offset) +
            track(geo, d - lo, i - 1, 2 * s + 1, offset + lo))


def track_sum(geo, x, d):
    """Brute-force integer sum along the discretized track of row d."""
    x = np.asarray(x, dtype=np.int64)
    total = np.zeros(x.shape[1], dtype=np.int64)
    for c, offset, m in track(geo, d):
        for j in range(m + 1):
            lag = offset + j
            total[lag:] += x[c, :x.shape[1] - lag]
    return total
