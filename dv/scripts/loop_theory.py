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
SLIP_SEEDS = [1, 2, 3]
SETTLE_LEVELS = [30.0, 35.0]
SETTLE_SEEDS = [1, 2, 3]


# reset values of PLL_P1, PLL_W1 and PLL_A1 (mantissa, shift), which act in phase lock
PLL_GAINS = [(34251, 0), (51227, 8), (37992, 14)]
NCO_HZ = 61.38e6 / 2**32


def noise_bandwidth():
    # replica phase at mid-integration after an impulse on the discriminator; an update's carrier word takes
    # effect one integration after the dump, as in the correlator
    kp, kw, ka = [m / 2**s / 16 * NCO_HZ for m, s in PLL_GAINS]
    length = 20000
    replica = np.zeros(length)
    word = np.zeros(length)
    rate = frequency = 0.0
    for k in range(length):
        if k >= 2:
            replica[k] = replica[k - 1] + INTEGRATION_S * ((word[k - 3] if k >= 3 else 0.0) + word[k - 2]) / 2
        error = (1.0 if k == 0 else 0.0) - replica[k]
        rate += ka * error
        frequency += rate + kw * error
        word[k] = frequency + kp * error
    return np.sum(replica**2) / (2 * INTEGRATION_S)


def theory_cycles(cn0_dbhz):
    # costas thermal noise with squaring loss
    cn0 = 10.0 ** (cn0_dbhz / 10.0)
    variance = BANDWIDTH_HZ / cn0 * (1.0 + 1.0 / (2.0 * INTEGRATION_S * cn0))
    return np.sqrt(variance) / (2.0 * np.pi)


def run(program, *args):
    out = subprocess.run([program, *[str(a) for a in args]], check=True, capture_output=True, text=True)
    words = out.stdout.split()
    if len(words) < 3 or words[0] != args[0]:
        raise RuntimeError(f"unparsed output of {args}: {out.stdout!r}")
    return {words[k]: words[k + 1] for k in range(1, len(words) - 1, 2)}


def main():
    program = sys.argv[1]
    passed = 0
    failed = 0

    bandwidth = noise_bandwidth()
    print(f"noise bandwidth of the reset PLL gains with the update delay: {bandwidth:.2f} Hz "
          f"(theory below at {BANDWIDTH_HZ:.0f} Hz, so a ratio of {np.sqrt(bandwidth / BANDWIDTH_HZ):.3f} is expected)")
    print("C/N0 dB-Hz  theory cycles  measured cycles  ratio  95% interval  slips  verdict")
    for level in LEVELS:
        f = run(program, "jitter", level, SECONDS)
        measured = float(f["rms_cycles"])
        expected = theory_cycles(level)
        ratio = measured / expected
        # the error samples are correlated over about 1 / (4 Bn), so the interval uses that many fewer degrees
        dof = SECONDS * 4.0 * BANDWIDTH_HZ
        low = ratio * np.sqrt(dof / stats.chi2.ppf(0.975, dof))
        high = ratio * np.sqrt(dof / stats.chi2.ppf(0.025, dof))
        ok = abs(ratio - 1.0) <= JITTER_LIMIT and int(f["slips"]) == 0 and f["lost"] == "0"
        passed += ok
        failed += not ok
        print(f"{level:10.1f}  {expected:13.5f}  {measured:15.5f}  {ratio:5.2f}  {low:5.2f} to {high:4.2f}  "
              f"{f['slips']:>5}  {'met' if ok else 'missed'}")

    for seed in SLIP_SEEDS:
        f = run(program, "slips", 35, SECONDS, 0.05, seed)
        ok = int(f["slips"]) == 0 and f["lost"] == "0"
        passed += ok
        failed += not ok
        print(f"35 dB-Hz, 5 % pulses, {SECONDS:.0f} s, seed {seed}: {f['slips']} half-cycle slips, "
              f"{'lost lock' if f['lost'] == '1' else 'no loss of lock'}, jitter {float(f['rms_cycles']):.5f} cycle, "
              f"{f['pairs']} pairs, {100 * float(f['blanked']):.3f} % of samples blanked, "
              f"kept power {float(f['noise_power']):.3f} times noise ({'met' if ok else 'missed'})")

    # start at the right frequency straight at the test level, with no pull-in at a higher level
    for level, seed in [(level, seed) for level in SETTLE_LEVELS for seed in SETTLE_SEEDS]:
        f = run(program, "settle", level, SECONDS, seed)
        ok = int(f["slips"]) == 0 and f["lost"] == "0"
        passed += ok
        failed += not ok
        lost = f"lost lock at {int(f['lost_ms']) / 1000:.2f} s" if f["lost"] == "1" else "no loss of lock"
        first = f"{int(f['lock_ms']) / 1000:.2f} s" if int(f["lock_ms"]) >= 0 else "never"
        print(f"settling at {level:.0f} dB-Hz, {SECONDS:.0f} s, seed {seed}: {f['slips']} half-cycle slips, {lost}, "
              f"phase lock first at {first}, {int(f['locked_ms']) / 1000:.2f} s in phase lock "
              f"({'met' if ok else 'missed'})")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
