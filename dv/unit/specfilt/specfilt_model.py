"""Bit-exact model of lbf_specfilt, written from doc/spec/specfilt.rst."""

import numpy as np

N = 256
HALF = 128
PARTITIONS = 4
COEF_FRAC = 14
CPLX_MAX = (1 << 23) - 1
CPLX_MIN = -(1 << 23)
BANK_SELFTEST = 2

BITREV7 = np.array([int(format(i, "07b")[::-1], 2) for i in range(HALF)])


def unit_spectrum():
    coef = np.zeros((PARTITIONS, N, 2), dtype=np.int64)
    coef[0, :, 0] = 1 << COEF_FRAC
    return coef


def filter_block(history, coef, partitions, block):
    """history[p] is X_(j-p) by bin as (re, im) int arrays, coef[p, k] is (re, im)."""
    acc_re = np.zeros(N, dtype=object)
    acc_im = np.zeros(N, dtype=object)
    for p in range(PARTITIONS):
        if p >= partitions or p > block:
            continue
        x_re = history[p][0].astype(object)
        x_im = history[p][1].astype(object)
        h_re = coef[p, :, 0].astype(object)
        h_im = coef[p, :, 1].astype(object)
        acc_re += h_re * x_re - h_im * x_im
        acc_im += h_re * x_im + h_im * x_re
    half = 1 << (COEF_FRAC - 1)
    y_re = np.array([min(max((v + half) >> COEF_FRAC, CPLX_MIN), CPLX_MAX) for v in acc_re])
    y_im = np.array([min(max((v + half) >> COEF_FRAC, CPLX_MIN), CPLX_MAX) for v in acc_im])
    return y_re.astype(np.int64), y_im.astype(np.int64)


class Stream:
    """Spectra of the current line of one stream, newest first."""

    def __init__(self):
        self.history = []

    def push(self, block, spectrum):
        if block == 0:
            self.history = []
        self.history.insert(0, spectrum)
        del self.history[PARTITIONS:]
        return self.history
