#!/usr/bin/env python3
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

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

# handover pull-in: 1 g along the line of sight is 9.80665 / (299,792,458 / 1,207.14 MHz) Hz/s at the carrier
PULLIN_LEVELS = [35.0, 40.0, 45.0]
PULLIN_RATES = [0.0, 9.80665 * 1207.14e6 / 299792458.0]
PULLIN_RUNS = 200
PULLIN_SECONDS = 5.0
PULLIN_CHUNK = 25
LOCK_LIMIT_MS = 1000
PULLIN_SHARE = {35.0: 0.95, 40.0: 0.99, 45.0: 0.99}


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


def pullin_runs(program, starts):
    jobs = int(os.environ.get("DRN_MEASURE_THREADS", os.cpu_count() or 1))
    tasks = [(level, rate, first)
             for level in PULLIN_LEVELS for rate in PULLIN_RATES for first in range(1, PULLIN_RUNS + 1, PULLIN_CHUNK)]

    def chunk(task):
        level, rate, first = task
        args = ["handover", level, f"{rate:.3f}", PULLIN_SECONDS, first, min(PULLIN_CHUNK, PULLIN_RUNS + 1 - first),
                starts]
        out = subprocess.run([program, *[str(a) for a in args]], check=True, capture_output=True, text=True)
        rows = []
        for line in out.stdout.splitlines():
            words = line.split()
            if len(words) < 3 or words[0] != "handover":
                raise RuntimeError(f"unparsed output of {args}: {line!r}")
            rows.append({words[k]: words[k + 1] for k in range(1, len(words) - 1, 2)})
        if len(rows) != args[5]:
            raise RuntimeError(f"{len(rows)} runs reported by {args}")
        return level, rate, rows

    with ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        results = list(pool.map(chunk, tasks))
    cells = {}
    for level, rate, rows in results:
        cells.setdefault((level, rate), []).extend(rows)
    return cells


def pullin_verdict(row):
    lock = int(row["lock_ms"])
    held = int(row["slips"]) == 0 and int(row["drops"]) == 0 and row["lost"] == "0"
    return 0 <= lock < LOCK_LIMIT_MS and held


def pullin_failure(row):
    lock = int(row["lock_ms"])
    what = []
    if row["lost"] == "1":
        what.append(f"lost lock at {int(row['lost_ms']) / 1000:.2f} s")
    if lock < 0:
        what.append("no phase lock")
    elif lock >= LOCK_LIMIT_MS:
        what.append(f"phase lock first at {lock / 1000:.2f} s")
    else:
        what.append(f"phase lock at {lock / 1000:.2f} s")
    if int(row["drops"]):
        what.append(f"dropped {row['drops']} times, first at {int(row['first_drop_ms']) / 1000:.2f} s")
    if int(row["bad_locked"]):
        what.append(f"{row['bad_locked']} locked updates beyond 45 degrees from {int(row['first_bad_ms']) / 1000:.2f} s, "
                    f"worst {360 * float(row['worst_locked']):.0f} degrees")
    if int(row["bad_declares"]):
        what.append(f"{row['bad_declares']} declarations beyond 45 degrees")
    if int(row["slips"]):
        what.append(f"{row['slips']} half-cycle slips after lock")
    return ", ".join(what)


def describe_starts(starts):
    errors = np.loadtxt(starts, ndmin=2)
    if errors.shape[0] == 0 or errors.shape[1] != 2:
        raise RuntimeError(f"no start errors in {starts}")
    chips, hz = np.abs(errors[:, 0]), np.abs(errors[:, 1])
    return (f"Start errors drawn with replacement from the {len(hz)} detected 40 dB-Hz searches of the acquisition "
            f"statistic: carrier within 160 Hz in {100 * np.mean(hz <= 160):.1f} % and within 250 Hz in "
            f"{100 * np.mean(hz <= 250):.1f} % of them (largest {hz.max():.1f} Hz), code within 0.1 chip in "
            f"{100 * np.mean(chips <= 0.1):.1f} % (mean {np.mean(errors[:, 0]):+.4f}, largest {chips.max():.4f} chip), "
            "the same records at every C/N0. Carrier phase uniform.")


def pullin(program, starts, report):
    print(f"handover pull-in, {PULLIN_RUNS} runs of {PULLIN_SECONDS:.0f} s per case. {describe_starts(starts)}")
    print("targets (tracking chapter, Lock targets): at 40 and 45 dB-Hz at least 99 % of runs declare phase lock "
          "within 1 s of the start and keep it, with no slip, to the end of the run, at 35 dB-Hz at least 95 %. No "
          "update sets the phase lock bit while the true phase error exceeds 45 degrees, and no declared lock is "
          "dropped in a run with no slip.")
    print("C/N0 dB-Hz  rate Hz/s  runs  locked<1s  held  share  median lock s  declared>45deg  locked>45deg  "
          "dropped w/o slip  slipped  lost  verdict")
    cells = pullin_runs(program, starts)
    passed = failed = 0
    for level in PULLIN_LEVELS:
        for rate in PULLIN_RATES:
            rows = cells[(level, rate)]
            n = len(rows)
            locks = sorted(int(r["lock_ms"]) for r in rows if int(r["lock_ms"]) >= 0)
            early = sum(0 <= int(r["lock_ms"]) < LOCK_LIMIT_MS for r in rows)
            good = sum(pullin_verdict(r) for r in rows)
            declared = sum(int(r["bad_declares"]) > 0 for r in rows)
            locked_bad = sum(int(r["bad_locked"]) > 0 for r in rows)
            dropped = sum(int(r["drops"]) > 0 and int(r["slips"]) == 0 for r in rows)
            slipped = sum(int(r["slips"]) > 0 for r in rows)
            lost = sum(r["lost"] == "1" for r in rows)
            median = f"{locks[len(locks) // 2] / 1000:.2f}" if locks else "none"
            share = good / n
            ok = share >= PULLIN_SHARE[level] and declared == 0 and dropped == 0
            passed += ok
            failed += not ok
            print(f"{level:10.1f}  {rate:9.2f}  {n:4d}  {early:9d}  {good:4d}  {100 * share:4.1f}%  {median:>13}  "
                  f"{declared:14d}  {locked_bad:12d}  {dropped:16d}  {slipped:7d}  {lost:4d}  "
                  f"{'met' if ok else 'missed'}")
            for row in rows:
                if not pullin_verdict(row) or int(row["bad_declares"]):
                    report.append(f"{level:.0f} dB-Hz, {abs(float(row['rate'])):.1f} Hz/s"
                                  f"{'' if float(row['rate']) >= 0 else ' falling'}, seed {row['seed']}, start "
                                  f"{float(row['freq']):+.1f} Hz {float(row['chips']):+.3f} chip: "
                                  f"{pullin_failure(row)}")
    return passed, failed


def main():
    program = sys.argv[1]
    starts = sys.argv[2]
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

    report = []
    good, bad = pullin(program, starts, report)
    passed += good
    failed += bad
    for line in report:
        print(f"  {line}")
    if len(sys.argv) > 3:
        with open(sys.argv[3], "w") as out:
            out.write("\n".join(report) + "\n")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
