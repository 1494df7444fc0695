#!/usr/bin/env bash
# frame error rate of the fixed-point decoder model against the floating-point decoder on the same noise, first at
# the plain operating point and then behind the per-channel soft prompt scale, and the 1e-2 point behind the scale
# at one eighth, one and eight times the nominal amplitude
set -euo pipefail
out=${1:-build/ldpc_fer}
shift || true
mkdir -p "$out"
g++ -O2 -std=c++17 -pthread -Idv/model dv/scripts/ldpc_fer.cpp dv/model/drn_ldpc_model.cpp \
  dv/model/drn_ldpc_code.cpp dv/model/drn_gf64.cpp dv/model/drn_frame.cpp dv/model/drn_crc.cpp \
  dv/model/drn_trk_model.cpp dv/model/drn_fsync_model.cpp dv/model/drn_code.cpp -o "$out/ldpc_fer"
threads=${DRN_FER_THREADS:-2}
status=0
"$out/ldpc_fer" --threads "$threads" "$@" | tee "$out/ldpc_fer.txt" || status=1
"$out/ldpc_fer" --threads "$threads" --through 10240 | tee "$out/ldpc_through.txt" || status=1
"$out/ldpc_fer" --threads "$threads" --amplitudes 10240,1280,81920 --from 1.6 --to 2.1 --errors 40 \
  --max-frames 10000 | tee "$out/ldpc_scale.txt" || status=1
# one closing line over the three runs; a run that printed none counts as failed
awk -v status="$status" '/^[0-9]+ passed, [0-9]+ failed$/ { passed += $1; failed += $3; lines++ }
  END { if (lines < 3 || (status && !failed)) failed++; print passed + 0 " passed, " failed + 0 " failed" }' \
  "$out/ldpc_fer.txt" "$out/ldpc_through.txt" "$out/ldpc_scale.txt"
exit "$status"
