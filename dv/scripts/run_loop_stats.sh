#!/usr/bin/env bash
# builds the loop-statistics program on the model and compares it with theory
set -euo pipefail
out=${1:-build/loop}
mkdir -p "$out"
g++ -O2 -std=c++17 -Idv/model dv/scripts/drn_loop_stats.cpp dv/model/drn_trk_model.cpp \
  dv/model/drn_dump_gen.cpp dv/model/drn_corr_model.cpp dv/model/drn_code.cpp dv/model/drn_fe_model.cpp \
  dv/model/drn_signal.cpp -o "$out/drn_loop_stats"
python3 dv/scripts/loop_theory.py "$out/drn_loop_stats" "$out/pullin_failures.txt" | tee "$out/loop_stats.txt"
