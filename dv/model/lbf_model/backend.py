import math

import numpy as np

BLOCK_LEN = 128
FFT_LEN = 256
CPLX_W = 24
COEF_ONE = 1 << 14
IQ_W = 16


def saturate(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.clip(value, low, high)


def bitrev(value, width):
    result = 0
    for i in range(width):
        result |= ((value >> i) & 1) << (width - 1 - i)
    return result


BITREV8 = np.array([bitrev(m, 8) for m in range(FFT_LEN)])
BITREV7 = np.array([bitrev(t, 7) for t in range(BLOCK_LEN)])


# FFT
def twiddle_table():
    e = np.arange(FFT_LEN)
    cos = np.array([math.floor(COEF_ONE * math.cos(2 * math.pi * k / FFT_LEN) + 0.5) for k in e])
    sin = np.array([math.floor(COEF_ONE * math.sin(2 * math.pi * k / FFT_LEN) + 0.5) for k in e])
    return cos.astype(np.int64), sin.astype(np.int64)


TWIDDLE_COS, TWIDDLE_SIN = twiddle_table()


def _index_bit(bit):
    return (np.arange(FFT_LEN) >> bit) & 1


def fft(re, im, inverse=False):
    """Bit-exact lbf_fft on blocks [block, 256] of integer parts, natural order in and out.

    The pipeline's bit-reversed output order is undone here, so element k of the
    result is bin k (forward) or sample k (inverse).
    """
    re = np.array(re, dtype=np.int64, copy=True)
    im = np.array(im, dtype=np.int64, copy=True)
    m = np.arange(FFT_LEN)
    for stage in range(1, 9):
        b = 8 - stage
        h = 1 << b
        low = m[_index_bit(b) == 0]
        high = low + h
        ur, ui, vr, vi = re[:, low], im[:, low], re[:, high], im[:, high]
        sr, si, dr, di = ur + vr, ui + vi, ur - vr, ui - vi
        if not inverse:
            sr, si, dr, di = [(v + 1) >> 1 for v in (sr, si, dr, di)]
        re[:, low], im[:, low], re[:, high], im[:, high] = sr, si, dr, di

        if stage in (1, 3, 5, 7):
            rotate = m[(_index_bit(b) == 1) & (_index_bit(b - 1) == 1)]
            r, i = re[:, rotate].copy(), im[:, rotate].copy()
            if inverse:
                re[:, rotate], im[:, rotate] = -i, r
            else:
                re[:, rotate], im[:, rotate] = i, -r
        elif stage in (2, 4, 6):
            c = b + 1
            e = (m % (1 << b)) * (_index_bit(c) + 2 * _index_bit(b)) * (1 << (stage - 2))
            cos, sin = TWIDDLE_COS[e], TWIDDLE_SIN[e]
            if inverse:
                nr, ni = re * cos - im * sin, im * cos + re * sin
            else:
                nr, ni = re * cos + im * sin, im * cos - re * sin
            re, im = (nr + (1 << 13)) >> 14, (ni + (1 << 13)) >> 14

    re, im = saturate(re, CPLX_W), saturate(im, CPLX_W)
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    out_re[:, BITREV8] = re
    out_im[:, BITREV8] = im
    return out_re, out_im


# FRAMER, INPUT SIDE
def num_blocks(num_samples, discard):
    return (num_samples + discard - 1) // BLOCK_LEN + 1


def blocks(stream, num_blocks_):
    """Overlap-save blocks [block, 256] of one complex stream given as (re, im) int arrays."""
    re, im = (np.asarray(v, dtype=np.int64) for v in stream)
    halves = len(re) // BLOCK_LEN
    out_re = np.zeros((num_blocks_, FFT_LEN), dtype=np.int64)
    out_im = np.zeros((num_blocks_, FFT_LEN), dtype=np.int64)
    for j in range(num_blocks_):
        for part, h in enumerate((j - 1, j)):
            if 0 <= h < halves:
                span = slice(BLOCK_LEN * h, BLOCK_LEN * (h + 1))
                out_re[j, BLOCK_LEN * part:BLOCK_LEN * (part + 1)] = re[span]
                out_im[j, BLOCK_LEN * part:BLOCK_LEN * (part + 1)] = im[span]
    return out_re, out_im


# SPECTRAL FILTER
def spectra_from_taps(taps, partitions=None):
    """Coefficient codes [4, 256] (complex of ints) for a real impulse response."""
    taps = np.asarray(taps, dtype=np.float64)
    partitions = partitions or max(1, -(-len(taps) // BLOCK_LEN))
    codes = np.zeros((4, FFT_LEN), dtype=np.complex128)
    for p in range(partitions):
        piece = np.zeros(FFT_LEN)
        chunk = taps[BLOCK_LEN * p:BLOCK_LEN * (p + 1)]
        piece[:len(chunk)] = chunk
        spectrum = np.fft.fft(piece) * COEF_ONE
        re = np.clip(np.round(spectrum.real), -(1 << 15), (1 << 15) - 1)
        im = np.clip(np.round(spectrum.imag), -(1 << 15), (1 << 15) - 1)
        codes[p] = re + 1j * im
    return codes


def unit_spectra():
    codes = np.zeros((4, FFT_LEN), dtype=np.complex128)
    codes[0, :] = COEF_ONE
    return codes


def spectral_filter(x_re, x_im, spectra, partitions):
    """Y_j[k] for every block of one stream, natural bin order."""
    hr = np.real(spectra).astype(np.int64)
    hi = np.imag(spectra).astype(np.int64)
    count = x_re.shape[0]
    y_re = np.zeros_like(x_re)
    y_im = np.zeros_like(x_im)
    for j in range(count):
        acc_re = np.zeros(FFT_LEN, dtype=np.int64)
        acc_im = np.zeros(FFT_LEN, dtype=np.int64)
        for p in range(min(partitions, j + 1)):
            xr, xi = x_re[j - p], x_im[j - p]
            acc_re += hr[p] * xr - hi[p] * xi
            acc_im += hr[p] * xi + hi[p] * xr
        y_re[j] = saturate((acc_re + (1 << 13)) >> 14, CPLX_W)
        y_im[j] = saturate((acc_im + (1 << 13)) >> 14, CPLX_W)
    return y_re, y_im


# PULSE COMPRESSION OF ONE LINE
def compress(sums, num_samples, discard, partitions, spectra):
    """Framer, forward FFT, filter, inverse FFT and discard: RF beams [N, 4] from sums [N, 4]."""
    sums = np.asarray(sums, dtype=np.int64)
    count = num_blocks(num_samples, discard)
    rf = np.zeros((num_samples, 4), dtype=np.int64)
    for stream in range(2):
        x_re, x_im = blocks((sums[:, 2 * stream], sums[:, 2 * stream + 1]), count)
        f_re, f_im = fft(x_re, x_im)
        y_re, y_im = spectral_filter(f_re, f_im, spectra, partitions)
        t_re, t_im = fft(y_re, y_im, inverse=True)
        conv_re = t_re[:, BLOCK_LEN:].reshape(-1)
        conv_im = t_im[:, BLOCK_LEN:].reshape(-1)
        rf[:, 2 * stream] = conv_re[discard:discard + num_samples]
        rf[:, 2 * stream + 1] = conv_im[discard:discard + num_samples]
    return rf


# DEPTH GAIN, NCO AND DECIMATION
HALFBAND = {0: 32768, 1: 20169, 3: -5108, 5: 1716, 7: -466, 9: 73}  # even offsets are zero
HALFBAND_SHIFT = 16
HALFBAND_REACH = max(HALFBAND)


def halfband_taps():
    """The halfband impulse response h[-9] to h[9] as exact fractions of 1."""
    taps = np.zeros(2 * HALFBAND_REACH + 1)
    for j, value in HALFBAND.items():
        taps[HALFBAND_REACH + j] = taps[HALFBAND_REACH - j] = value / (1 << HALFBAND_SHIFT)
    return taps


def quarter_wave():
    table = []
    for i in range(1025):
        value = 32767 * math.sin(2 * math.pi * i / 4096)
        table.append(int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1))
    return np.array(table, dtype=np.int64)


QUARTER = quarter_wave()
SLOPE = np.array([round(512 * math.pi * d) for d in range(-8, 8)], dtype=np.int64)  # K[d + 8]


def table_sin(u):
    u = np.asarray(u) % 4096
    q, r = u >> 10, u % 1024
    return np.select([q == 0, q == 1, q == 2, q == 3],
                     [QUARTER[r], QUARTER[1024 - r], -QUARTER[r], -QUARTER[1024 - r]])


def table_cos(u):
    return table_sin((np.asarray(u) + 1024) % 4096)


def nco(phase):
    """cos and sin codes of 16-bit phases: table value and first-order residue correction."""
    phase = np.asarray(phase, dtype=np.int64)
    u = ((phase + 8) >> 4) % 4096
    d = ((phase + 8) % 16) - 8
    s, c = table_sin(u), table_cos(u)
    k = SLOPE[d + 8]
    return c - ((s * k + (1 << 23)) >> 24), s + ((c * k + (1 << 23)) >> 24)


def depth_gain(num_samples, table):
    table = np.asarray(table, dtype=np.int64) & 0xFFFF
    n = np.arange(num_samples)
    k, f = n >> 7, n % 128
    upper = np.where(k < 63, table[np.minimum(k + 1, 63)], table[63])
    return np.where(k < 63, table[k] + (((upper - table[k]) * f + 64) >> 7), table[63])


def halfband(v):
    """One decimating stage, zero-padded at both ends."""
    count = len(v)
    reach = HALFBAND_REACH
    padded = np.concatenate([np.zeros(reach, dtype=np.int64), v,
                             np.zeros(reach + 1, dtype=np.int64)])
    m = np.arange(count // 2)
    acc = np.zeros(count // 2, dtype=np.int64)
    for j, coefficient in HALFBAND.items():
        acc += coefficient * padded[2 * m - j + reach]
        if j:
            acc += coefficient * padded[2 * m + j + reach]
    return (acc + (1 << (HALFBAND_SHIFT - 1))) >> HALFBAND_SHIFT


def ddc(rf, decimation_code, gain_table, nco_step, output_shift):
    """I/Q [M, 4] complex and the saturation flag from RF beams [N, 4]."""
    rf = np.asarray(rf, dtype=np.int64)
    num_samples = rf.shape[0]
    gain = depth_gain(num_samples, gain_table)
    n = np.arange(num_samples, dtype=np.int64)
    phase = (n * (nco_step & 0xFFFF)) % (1 << 16)
    cos, sin = nco(phase)
    outputs = []
    saturated = False
    for beam in range(4):
        a = (rf[:, beam] * gain + (1 << 11)) >> 12
        parts = [(a * cos + (1 << 14)) >> 15, (a * -sin + (1 << 14)) >> 15]
        for stage in range(1, 4):
            if decimation_code >= stage:
                parts = [halfband(v) for v in parts]
        result = []
        for y in parts:
            if output_shift:
                y = (y + (1 << (output_shift - 1))) >> output_shift
            clipped = saturate(y, IQ_W)
            saturated |= bool(np.any(clipped != y))
            result.append(clipped)
        outputs.append(result[0] + 1j * result[1])
    return np.stack(outputs, axis=1), saturated


def backend(sums, entry, spectra, gain_table, nco_step, output_shift):
    """Whole back end of one line: beam sums [N, 4] to I/Q [M, 4] and the saturation flag.

    entry is a decoded scan entry (num_samples, decimation, partitions, discard).
    """
    rf = compress(sums, entry["num_samples"], entry["discard"], entry["partitions"], spectra)
    return ddc(rf, entry["decimation"], gain_table, nco_step, output_shift)
