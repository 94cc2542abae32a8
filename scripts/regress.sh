#!/usr/bin/env bash
# Runs the tests of a list through the simulator command given in SIM_CMD.
# A test passes only with exit status 0 and a "TEST PASSED" line; a test
# named in the known-failure list is reported and does not fail the run.
set -u
list=$1
known=${2:-/dev/null}
out=${BUILD:-build}/test
mkdir -p "$out"
fail=0
count=0
while read -r name build seed extra; do
  case "$name" in ''|'#'*) continue ;; esac
  count=$((count + 1))
  log="$out/$name.b$build.s$seed.log"
  start=$(date +%s)
  # shellcheck disable=SC2086
  eval "$SIM_CMD" +define+MB_TB_BUILD=$build $extra "$(printf -- "$SIM_SEED_FMT" "$seed")" "+TEST=$name" > "$log" 2>&1
  status=$?
  took=$(( $(date +%s) - start ))
  if [ $status -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    verdict=PASS
  elif grep -qx "$name" "$known"; then
    verdict=KNOWN-FAIL
  else
    verdict=FAIL
    fail=$((fail + 1))
  fi
  printf '%-10s %-32s build %s seed %-6s %4ss\n' "$verdict" "$name" "$build" "$seed" "$took"
done < "$list"
if [ "$count" -eq 0 ]; then
  echo "no test was run"
  exit 1
fi
echo "$count tests, $fail unexpected failures"
[ $fail -eq 0 ]
