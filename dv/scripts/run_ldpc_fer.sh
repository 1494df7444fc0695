#!/usr/bin/env bash
# frame error rate of the fixed-point decoder model against the floating-point decoder, on the same noise, and its
# 1e-2 point behind the per-channel soft prompt scale at one eighth, one and eight times the nominal amplitude
set -euo pipefail
out=${1:-build/ldpc_fer}
shift || true
mkdir -p "$out"
g++ -O2 -std=c++17 -pthread -Idv/model dv/scripts/ldpc_fer.cpp dv/model/drn_ldpc_model.cpp \
  dv/model/drn_ldpc_code.cpp dv/model/drn_gf64.cpp dv/model/drn_frame.cpp dv/model/drn_crc.cpp \
  dv/model/drn_trk_model.cpp dv/model/drn_fsync_model.cpp dv/model/drn_code.cpp -o "$out/ldpc_fer"
status=0
"$out/ldpc_fer" --threads "${DRN_FER_THREADS:-2}" "$@" | tee "$out/ldpc_fer.txt" || status=1
"$out/ldpc_fer" --threads "${DRN_FER_THREADS:-2}" --amplitudes 10240,1280,81920 --from 1.8 --to 2.1 --errors 40 \
  --max-frames 10000 | tee "$out/ldpc_scale.txt" || status=1
# one closing line over both runs; a run that printed none counts as failed
awk -v status="$status" '/^[0-9]+ passed, [0-9]+ failed$/ { passed += $1; failed += $3; lines++ }
  END { if (lines < 2 || (status && !failed)) failed++; print passed + 0 " passed, " failed + 0 " failed" }' \
  "$out/ldpc_fer.txt" "$out/ldpc_scale.txt"
exit "$status"
