"""Bit-exact model of lbf_fft and lbf_pair_reorder, written from doc/spec/fft.rst."""

import numpy as np

N = 256
HALF = 128
TWIDDLE_FRAC = 14
CPLX_MAX = (1 << 23) - 1
CPLX_MIN = -(1 << 23)


def bitrev(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


BITREV7 = np.array([bitrev(i, 7) for i in range(HALF)])
BITREV8 = np.array([bitrev(i, 8) for i in range(N)])


def round_half_up(value):
    return np.floor(value + 0.5).astype(np.int64)


def twiddle_table():
    k = np.arange(N)
    cos = round_half_up(np.cos(2 * np.pi * k / N) * (1 << TWIDDLE_FRAC))
    sin = round_half_up(np.sin(2 * np.pi * k / N) * (1 << TWIDDLE_FRAC))
    return cos, sin


TW_COS, TW_SIN = twiddle_table()


def shift_round(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def saturate(value):
    return np.clip(value, CPLX_MIN, CPLX_MAX)


def check_width(value, width):
    limit = 1 << (width - 1)
    assert np.all(value >= -limit) and np.all(value < limit), f"value outside {width} bits"


def fft_block(re, im, inverse):
    """Transforms one block given in natural order; returns the 256 positions m."""
    re = np.asarray(re, dtype=np.int64).copy()
    im = np.asarray(im, dtype=np.int64).copy()
    m = np.arange(N)
    shift = 0 if inverse else 1
    width = 25
    for stage in range(1, 9):
        bit = 8 - stage
        span = 1 << bit
        low = (m & span) == 0
        upper = m[low]
        lower = upper + span
        ur, ui, vr, vi = re[upper], im[upper], re[lower], im[lower]
        re[upper] = shift_round(ur + vr, shift)
        im[upper] = shift_round(ui + vi, shift)
        re[lower] = shift_round(ur - vr, shift)
        im[lower] = shift_round(ui - vi, shift)
        if inverse:
            width += 1
        check_width(re, width)
        check_width(im, width)

        if stage in (1, 3, 5, 7):
            sel = ((m >> bit) & 1).astype(bool) & ((m >> (bit - 1)) & 1).astype(bool)
            old_re, old_im = re[sel].copy(), im[sel].copy()
            if inverse:
                re[sel], im[sel] = -old_im, old_re
            else:
                re[sel], im[sel] = old_im, -old_re
        elif stage in (2, 4, 6):
            top = 9 - stage
            rest = m & ((1 << (8 - stage)) - 1)
            k = rest * (((m >> top) & 1) + 2 * ((m >> (top - 1)) & 1)) << (stage - 2)
            c, s = TW_COS[k], TW_SIN[k]
            if inverse:
                new_re = re * c - im * s
                new_im = im * c + re * s
            else:
                new_re = re * c + im * s
                new_im = im * c - re * s
            re = shift_round(new_re, TWIDDLE_FRAC)
            im = shift_round(new_im, TWIDDLE_FRAC)
            check_width(re, width)
            check_width(im, width)
    return saturate(re), saturate(im)


def fft_spectrum(re, im, inverse):
    """Result indexed by bin (forward) or by time sample (inverse)."""
    pos_re, pos_im = fft_block(re, im, inverse)
    out_re = np.empty(N, dtype=np.int64)
    out_im = np.empty(N, dtype=np.int64)
    out_re[BITREV8] = pos_re
    out_im[BITREV8] = pos_im
    return out_re, out_im


def output_order(re, im):
    """Per output cycle t: lane 0 index bitrev7(t), lane 1 index bitrev7(t) + 128."""
    lane0 = BITREV7
    lane1 = BITREV7 + HALF
    return (re[lane0], im[lane0]), (re[lane1], im[lane1])


def block_cycles(x_re, x_im, inverse):
    """Natural-order block in, list of 128 output cycles ((re0, im0), (re1, im1)) out."""
    out_re, out_im = fft_spectrum(x_re, x_im, inverse)
    (r0, i0), (r1, i1) = output_order(out_re, out_im)
    return np.stack([r0, i0, r1, i1], axis=1)
