#!/usr/bin/env bash
# builds the loop-statistics program on the model and compares it with theory, with handover starts drawn from the
# acquisition statistic's records (beside this folder under make measure, or the second argument)
set -euo pipefail
out=${1:-build/loop}
records=${2:-$(dirname "$out")/acq_stats/acq_stats.csv}
mkdir -p "$out"

# without the acquisition statistic's records, its 500 signal searches at 40 dB-Hz are run here on the model
if [ ! -s "$records" ]; then
  records=$out/acq_stats.csv
  g++ -O2 -std=c++17 -pthread -Idv/model dv/scripts/acq_stats.cpp dv/model/drn_acq_model.cpp dv/model/drn_code.cpp \
    dv/model/drn_signal.cpp dv/model/drn_fe_model.cpp -o "$out/acq_stats"
  "$out/acq_stats" --searches 500 --noise-searches 0 --strong-searches 0 \
    --threads "${DRN_MEASURE_THREADS:-$(nproc)}" --out "$records" >"$out/acq_stats.txt" || true
fi

# start error and frequency error of the detected searches with signal
awk -F, 'NR == 1 {
    for (k = 1; k <= NF; k++) column[$k] = k
    next
  }
  $column["signal"] == 1 && $column["correct"] == 1 {
    print $column["start_error"], $column["frequency_error_hz"]
  }' "$records" >"$out/starts.txt"
if [ ! -s "$out/starts.txt" ]; then
  printf "FAIL loop_stats/starts: no detected search in %s\n0 passed, 1 failed\n" "$records" | tee "$out/loop_stats.txt"
  exit 1
fi

g++ -O2 -std=c++17 -Idv/model dv/scripts/drn_loop_stats.cpp dv/model/drn_trk_model.cpp \
  dv/model/drn_dump_gen.cpp dv/model/drn_corr_model.cpp dv/model/drn_code.cpp dv/model/drn_fe_model.cpp \
  dv/model/drn_signal.cpp -o "$out/drn_loop_stats"
python3 dv/scripts/loop_theory.py "$out/drn_loop_stats" "$out/starts.txt" "$out/pullin_failures.txt" \
  | tee "$out/loop_stats.txt"
