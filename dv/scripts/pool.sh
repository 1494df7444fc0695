# shellcheck shell=bash
# with_slot runs its arguments while holding one slot of the pool in DRN_POOL, a folder of lock
# files shared by the test run, the mutant rows and CI, so runners together never start more jobs
# than there are slots; without a pool it runs them at once
with_slot() {
  if [ -z "${DRN_POOL:-}" ]; then
    "$@"
    return
  fi
  local slot fd status
  while :; do
    for slot in "$DRN_POOL"/slot.*; do
      exec {fd}>>"$slot"
      if flock -n "$fd"; then
        "$@"
        status=$?
        exec {fd}>&-
        return "$status"
      fi
      exec {fd}>&-
    done
    sleep "${DRN_POOL_WAIT:-1}"
  done
}
