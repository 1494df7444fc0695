#!/usr/bin/env bash
# 500-search detection and false-alarm measurement on the acquisition model with the theoretical figures beside it,
# the handed-over frequencies of the detected searches at 40 and 55 dB-Hz,
# and 20 of those searches run through the RTL on the large build beside the model run
set -uo pipefail
out=$(realpath -m "${1:-build/acq_stats}")
threads=${DRN_MEASURE_THREADS:-$(nproc)}
parts=${DRN_MATCH_JOBS:-2}
mkdir -p "$out"

match() {
  # the verilated design is compiled with -O2 instead of -Os to shorten the 20 full searches
  if ! make -s -f dv/scripts/suite.mk SUITE=acq_cycles OUT="$out/match" SUITE_CPP=dv/tests/acq_cycles/acq_match.cpp \
    SUITE_VFLAGS="+define+DRN_ACQ_LARGE -MAKEFLAGS OPT_FAST=-O2" \
    >"$out/match.build.log" 2>&1; then
    echo "FAIL build (see $out/match.build.log)" >"$out/match_build.log"
    return
  fi
  for part in $(seq 0 $((parts - 1))); do
    "$out/match/Vdrn_acq_tb" +verilator+rand+reset+2 +verilator+seed+1 +part="$part" +parts="$parts" \
      >"$out/match_$part.log" 2>&1 &
  done
  wait
}
rm -f "$out"/match_*.log
match &
match_pid=$!

if g++ -O2 -std=c++17 -pthread -Idv/model dv/scripts/acq_stats.cpp dv/model/drn_acq_model.cpp dv/model/drn_code.cpp \
  dv/model/drn_signal.cpp dv/model/drn_fe_model.cpp -o "$out/acq_stats"; then
  "$out/acq_stats" --searches 500 --threads "$threads" --out "$out/acq_stats.csv" | tee "$out/acq_stats.txt"
  python3 dv/scripts/acq_theory.py "$out/acq_stats.csv" | tee -a "$out/acq_stats.txt"
else
  echo "FAIL acq_stats/build" | tee "$out/acq_stats.txt"
fi
wait "$match_pid"

# every one of the 20 searches must report, a missing one counts as failed
cat "$out"/match_*.log | grep -E "^(PASS|FAIL|  search)" | sed -E 's/^(PASS|FAIL) /\1 acq_match\//' | tee "$out/match.txt"
matched=$(grep -c "^PASS acq_match/search_" "$out/match.txt")
passed=$(grep -c "^PASS " "$out/acq_stats.txt")
failed=$(grep -c "^FAIL " "$out/acq_stats.txt")
echo "RTL against the model: $matched of 20 searches bit for bit"
echo "$((passed + matched)) passed, $((failed + 20 - matched)) failed"
[ "$((failed + 20 - matched))" -eq 0 ]
