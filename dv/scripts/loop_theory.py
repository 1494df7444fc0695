#!/usr/bin/env python3
import subprocess
import sys

import numpy as np
from scipy import stats

BANDWIDTH_HZ = 10.0
INTEGRATION_S = 1e-3
JITTER_LIMIT = 0.20
LEVELS = [30.0, 35.0, 40.0, 45.0]
SECONDS = 10.0


def theory_cycles(cn0_dbhz):
    # costas thermal noise with squaring loss
    cn0 = 10.0 ** (cn0_dbhz / 10.0)
    variance = BANDWIDTH_HZ / cn0 * (1.0 + 1.0 / (2.0 * INTEGRATION_S * cn0))
    return np.sqrt(variance) / (2.0 * np.pi)


def fields(line):
    words = line.split()
    return {words[k]: words[k + 1] for k in range(1, len(words) - 1, 2)}


def main():
    program = sys.argv[1]
    failed = 0
    print("C/N0 dB-Hz  theory cycles  measured cycles  ratio  95% interval  verdict")
    for level in LEVELS:
        out = subprocess.run([program, "jitter", str(level), str(SECONDS)], check=True, capture_output=True, text=True)
        f = fields(out.stdout.strip())
        measured = float(f["rms_cycles"])
        expected = theory_cycles(level)
        ratio = measured / expected
        # the error samples are correlated over about 1 / (4 Bn), so the interval uses that many fewer degrees
        dof = SECONDS * 4.0 * BANDWIDTH_HZ
        low = ratio * np.sqrt(dof / stats.chi2.ppf(0.975, dof))
        high = ratio * np.sqrt(dof / stats.chi2.ppf(0.025, dof))
        ok = abs(ratio - 1.0) <= JITTER_LIMIT and int(f["slips"]) == 0 and f["lost"] == "0"
        failed += not ok
        print(f"{level:10.1f}  {expected:13.5f}  {measured:15.5f}  {ratio:5.2f}  {low:5.2f}-{high:4.2f}  "
              f"{'met' if ok else 'missed'}")

    out = subprocess.run([program, "slips", "35", str(SECONDS), "0.05"], check=True, capture_output=True, text=True)
    f = fields(out.stdout.strip())
    ok = int(f["slips"]) == 0 and f["lost"] == "0"
    failed += not ok
    print(f"slips at 35 dB-Hz, 5 % blanked, {SECONDS:.0f} s: {f['slips']} ({'met' if ok else 'missed'})")
    print(f"{len(LEVELS) + 1 - failed} passed, {failed} failed")


if __name__ == "__main__":
    main()
