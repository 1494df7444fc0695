#!/usr/bin/env bash
# 500-search detection and false-alarm measurement on the acquisition model, with the theoretical figures beside it
set -euo pipefail
out=${1:-build/acq_stats}
mkdir -p "$out"
g++ -O2 -std=c++17 -pthread -Idv/model dv/scripts/acq_stats.cpp dv/model/drn_acq_model.cpp dv/model/drn_code.cpp \
  dv/model/drn_signal.cpp dv/model/drn_fe_model.cpp \
  -o "$out/acq_stats"
status=0
"$out/acq_stats" --searches 500 --threads "$(nproc)" --out "$out/acq_stats.csv" | tee "$out/acq_stats.txt" || status=$?
python3 dv/scripts/acq_theory.py "$out/acq_stats.csv" | tee -a "$out/acq_stats.txt" || status=1
exit "$status"
