#!/usr/bin/env bash
# frame error rate of the fixed-point decoder model against the floating-point decoder, on the same noise
set -euo pipefail
out=${1:-build/ldpc_fer}
shift || true
mkdir -p "$out"
g++ -O2 -std=c++17 -pthread -Idv/model dv/scripts/ldpc_fer.cpp dv/model/drn_ldpc_model.cpp \
  dv/model/drn_ldpc_code.cpp dv/model/drn_gf64.cpp dv/model/drn_frame.cpp dv/model/drn_crc.cpp \
  -o "$out/ldpc_fer"
"$out/ldpc_fer" --threads "${DRN_FER_THREADS:-2}" "$@" | tee "$out/ldpc_fer.txt"
