#!/usr/bin/env python3
# cells are taken as noncentral chi-square with 2N degrees of freedom over the floor. The losses counted are the
# 50 us partial sinc, the 20-partial window at the offset from the nearest bin, the half-chip phase grid and 0.55 dB
# of 2-bit quantization. The 4-bit input, the decimation filter and its aliasing are not counted.

import csv
import sys

import numpy as np
from scipy import stats

PHASES = 20460
BINS = 32
LANES = 1024
NONCOH = 10
EDGE_NONCOH = 5
ALPHA = 0x0300 / 256
VERIFY_ALPHA = 0x0280 / 256
EDGE_ALPHA = 0x0366 / 256
BOX = 15
PARTIAL_S = 1023 / 20.46e6
QUANTIZATION_DB = 0.55


def window_gain(offset_hz):
    n = np.arange(20)
    response = np.abs(np.sum(np.exp(2j * np.pi * offset_hz * n * PARTIAL_S))) / 20
    return response**2


def coherent_snr(cn0, doppler_hz, centre_hz, code_offset):
    residual = doppler_hz - centre_hz
    partial = np.sinc(residual * PARTIAL_S) ** 2
    nearest = np.round(residual / 625.0) * 625.0
    scallop = window_gain(residual - nearest)
    code = (1 - code_offset) ** 2
    return 10 ** (cn0 / 10) * 1e-3 * partial * scallop * code * 10 ** (-QUANTIZATION_DB / 10)


def cell_sf(x, noncoh, snr):
    # cell over floor exceeds x
    return stats.ncx2.sf(2 * noncoh * x, 2 * noncoh, 2 * noncoh * snr) if snr > 0 else stats.chi2.sf(2 * noncoh * x, 2 * noncoh)


def search_detection(cn0, doppler_hz):
    cells = PHASES * BINS
    grid = np.linspace(ALPHA, 40, 4000)
    noise_cdf = stats.chi2.cdf(2 * NONCOH * grid, 2 * NONCOH) ** cells
    total = 0.0
    offsets = np.linspace(0, 0.25, 6)
    for offset in offsets:
        snr = coherent_snr(cn0, doppler_hz, 312.5, offset)
        density = stats.ncx2.pdf(2 * NONCOH * grid, 2 * NONCOH, 2 * NONCOH * snr) * 2 * NONCOH
        first = np.trapezoid(density * noise_cdf, grid)
        edge = abs(doppler_hz - 312.5) > 9375
        verify_snr = coherent_snr(cn0, doppler_hz, doppler_hz, offset)
        if edge:
            verify = cell_sf(EDGE_ALPHA, EDGE_NONCOH, verify_snr)
        else:
            verify = cell_sf(VERIFY_ALPHA, NONCOH, verify_snr)
        total += first * verify
    return total / len(offsets)


def false_alarm():
    cells = PHASES * BINS
    first = 1 - stats.chi2.cdf(2 * NONCOH * ALPHA, 2 * NONCOH) ** cells
    verify = 1 - stats.chi2.cdf(2 * NONCOH * VERIFY_ALPHA, 2 * NONCOH) ** BOX
    edge = 1 - stats.chi2.cdf(2 * EDGE_NONCOH * EDGE_ALPHA, 2 * EDGE_NONCOH) ** (2 * BOX)
    return first * ((30 / 32) * verify + (2 / 32) * edge)


def main():
    if len(sys.argv) < 2:
        print("usage: acq_theory.py acq_stats.csv [cn0]", file=sys.stderr)
        return 2
    cn0 = float(sys.argv[2]) if len(sys.argv) > 2 else 40.0
    rows = list(csv.DictReader(open(sys.argv[1])))
    signal = [r for r in rows if r["signal"] == "1"]
    noise = [r for r in rows if r["signal"] == "0"]
    if not signal or not noise:
        print("FAIL acq_theory/input: no signal or no noise rows")
        return 1

    print(f"theory at {cn0:.1f} dB-Hz, N {NONCOH}, alpha {ALPHA:.3f}, verify alpha {VERIFY_ALPHA:.3f}, "
          f"edge alpha {EDGE_ALPHA:.3f}")
    print("  Doppler band (Hz)      model Pd   theory Pd")
    pd_theory = []
    for low in range(-10000, 10000, 2000):
        band = [r for r in signal if low <= float(r["doppler_hz"]) < low + 2000]
        centres = np.linspace(low + 100, low + 1900, 10)
        theory = float(np.mean([search_detection(cn0, f) for f in centres]))
        pd_theory.append(theory)
        model = sum(int(r["correct"]) for r in band) / len(band) if band else float("nan")
        print(f"  {low:6d} to {low + 2000:6d}      {model:7.3f}    {theory:7.3f}")
    model_pd = sum(int(r["correct"]) for r in signal) / len(signal)
    model_pfa = sum(int(r["outcome"]) == 3 for r in noise) / len(noise)
    print(f"  all                     {model_pd:7.3f}    {np.mean(pd_theory):7.3f}")
    print(f"false alarm per search: model {model_pfa:.4f} ({len(noise)} searches), theory {false_alarm():.4f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
