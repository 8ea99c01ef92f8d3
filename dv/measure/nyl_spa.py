#!/usr/bin/env python3
# ==============================================================================
# nyl_spa.py
# Floating-point layered sum-product decoder and NAND page
# ==============================================================================
"""Floating-point sum-product decoding over the NAND page model."""
import argparse
import sys
from math import erfc, log, sqrt
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tools"))
from nyl_codegen import load_code, load_inverse  # noqa: E402

HARD_LEVEL = 3
NUM_BINS = 8
# Messages stay below about 37 and above 2e-12 in magnitude
TANH_FLOOR = 1.0e-12
TANH_CEILING = 1.0 - 1.0e-16

# ------------------------------------------------------------------------------
# NAND page: levels at +1 and -1, read levels at k * step * sigma, k = -3..3
# ------------------------------------------------------------------------------
def sigma_of(snr_db):
    return 10.0 ** (-snr_db / 20.0)


def levels_of(snr_db, step):
    sigma = sigma_of(snr_db)
    return np.array([(k - HARD_LEVEL) * step * sigma for k in range(NUM_BINS - 1)])


def bin_index(bin_number):
    """Planes read in a bin, plane 0 in bit 0 (Gray code over the bins)."""
    plane0 = bin_number < HARD_LEVEL + 1
    plane1 = 2 <= bin_number < 6
    plane2 = bin_number in (1, 2, 5, 6)
    return plane0 | plane1 << 1 | plane2 << 2


def normal_cdf(x, mean, sigma):
    return 0.5 * erfc((mean - x) / (sigma * sqrt(2.0)))


def bin_llrs(snr_db, step, planes):
    """Exact LLR of every bin, bins that read alike pooled."""
    sigma = sigma_of(snr_db)
    edges = [-np.inf] + list(levels_of(snr_db, step)) + [np.inf]
    mask = (1 << planes) - 1
    zero, one = {}, {}
    for b in range(NUM_BINS):
        index = bin_index(b) & mask
        zero[index] = zero.get(index, 0.0) + normal_cdf(edges[b + 1], 1.0, sigma) - normal_cdf(edges[b], 1.0, sigma)
        one[index] = one.get(index, 0.0) + normal_cdf(edges[b + 1], -1.0, sigma) - normal_cdf(edges[b], -1.0, sigma)
    return np.array([log(max(zero[bin_index(b) & mask], 1e-300) / max(one[bin_index(b) & mask], 1e-300))
                     for b in range(NUM_BINS)])


def read_bins(codewords, snr_db, step, rng):
    """Bin of every cell; bit 1 sits at -1."""
    sigma = sigma_of(snr_db)
    voltage = (1.0 - 2.0 * codewords) + sigma * rng.standard_normal(codewords.shape)
    return np.searchsorted(levels_of(snr_db, step), voltage, side="right").astype(np.int8)

# ------------------------------------------------------------------------------
# Code
# ------------------------------------------------------------------------------
class Code:
    def __init__(self, cases, name):
        header, self.layers = load_code(cases / f"{name}.code")
        self.z, self.rows, self.cols = header["z"], header["rows"], header["cols"]
        self.info = self.cols - self.rows
        self.inverse = load_inverse(cases / f"{name}.ainv", self.rows, self.z)
        lanes = np.arange(self.z)
        # Bit of edge j, lane i: c * Z + (i + s) mod Z
        self.bits = [np.array([c * self.z + (lanes + s) % self.z for c, s in layer]) for layer in self.layers]
        # p_i[t] = XOR over j, k of a_ij[k] s_j[t + k], a correlation done by FFT
        self.inverse_spectrum = np.conj(np.fft.rfft(self.inverse.astype(np.float64), axis=2))

    def codewords(self, count, rng):
        """Random information bits, parity p = A^-1 B m, one codeword per row."""
        messages = rng.integers(0, 2, (count, self.info, self.z), dtype=np.uint8)
        sums = np.zeros((count, self.rows, self.z), np.uint8)
        for r, layer in enumerate(self.layers):
            for c, s in layer:
                if c < self.info:
                    sums[:, r] ^= np.roll(messages[:, c], -s, axis=1)
        spectrum = np.einsum("ijf,bjf->bif", self.inverse_spectrum, np.fft.rfft(sums.astype(np.float64), axis=2))
        parity = np.rint(np.fft.irfft(spectrum, n=self.z, axis=2)).astype(np.int64) % 2
        return np.concatenate([messages, parity.astype(np.uint8)], axis=1).reshape(count, -1)

    def clean(self, hard):
        """Zero syndrome per column of hard, bits along axis 0."""
        result = np.ones(hard.shape[1], bool)
        for bits in self.bits:
            result &= ~np.bitwise_xor.reduce(hard[bits], axis=0).any(axis=0)
        return result

# ------------------------------------------------------------------------------
# Layered sum-product
# ------------------------------------------------------------------------------
def decode(code, channel, limit):
    """Decode channel LLRs, one codeword per column. Returns hard decisions and iterations."""
    count = channel.shape[1]
    hard = channel < 0
    iterations = np.zeros(count, np.int32)
    keep = ~code.clean(hard)
    index = np.flatnonzero(keep)
    posterior = channel[:, keep].astype(np.float64)
    messages = [np.zeros(bits.shape + (index.size,)) for bits in code.bits]
    for iteration in range(1, limit + 1):
        if index.size == 0:
            break
        for layer, bits in enumerate(code.bits):
            q = posterior[bits] - messages[layer]
            t = np.maximum(np.tanh(0.5 * np.abs(q)), TANH_FLOOR)
            others = np.prod(t, axis=0, keepdims=True) / t
            new = 2.0 * np.arctanh(np.minimum(others, TANH_CEILING))
            negative = q < 0
            parity = np.bitwise_xor.reduce(negative, axis=0, keepdims=True)
            new = np.where(parity ^ negative, -new, new)
            posterior[bits] = q + new
            messages[layer] = new
        iterations[index] = iteration
        hard[:, index] = posterior < 0
        keep = ~code.clean(posterior < 0)
        if not keep.all():
            index = index[keep]
            posterior = posterior[:, keep]
            messages = [m[..., keep] for m in messages]
    return hard, iterations


def measure(code, snr_db, step, planes, limit, count, seed, batch=100):
    """Frame errors over count codewords: a frame fails unless it decodes to the codeword sent."""
    rng = np.random.default_rng(seed)
    llr = bin_llrs(snr_db, step, planes)
    failures = 0
    iterations = 0
    for start in range(0, count, batch):
        size = min(batch, count - start)
        words = code.codewords(size, rng)
        if not code.clean(words.T.astype(bool)).all():
            raise RuntimeError("encoded codeword with a nonzero syndrome")
        channel = llr[read_bins(words, snr_db, step, rng)].T
        hard, used = decode(code, channel, limit)
        failures += int((hard.T != words.astype(bool)).any(axis=1).sum())
        iterations += int(used.sum())
    return failures, iterations / count


def main():
    parser = argparse.ArgumentParser(description="Floating-point sum-product frame error rate.")
    parser.add_argument("--cases", type=Path, default=ROOT / "dv" / "tests" / "cases")
    parser.add_argument("--code", default="default")
    parser.add_argument("--snr", type=float, nargs="+", required=True, help="cell-voltage SNR in dB")
    parser.add_argument("--step", type=float, default=0.4, help="read level step in sigmas")
    parser.add_argument("--planes", type=int, default=3)
    parser.add_argument("--limit", type=int, default=20)
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    code = Code(args.cases, args.code)
    for snr in args.snr:
        failures, mean = measure(code, snr, args.step, args.planes, args.limit, args.count, args.seed)
        print(f"snr {snr:.3f} dB  codewords {args.count}  failures {failures}  "
              f"fer {failures / args.count:.5f}  mean iterations {mean:.2f}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
