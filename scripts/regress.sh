#!/usr/bin/env bash
# Runs the tests of a list through the simulator command given in SIM_CMD.
# A test passes only with exit status 0 and a "TEST PASSED" line; a test
# named in the known-failure list is reported and does not fail the run.
# JOBS tests run at once. Each job slot sets SIM_SLOT, which the simulator
# command uses to keep a compile cache of its own, so two compiles never
# write one cache folder together.
set -u
list=$1
known=${2:-/dev/null}
jobs=${JOBS:-$(nproc)}
out=${BUILD:-build}/test
mkdir -p "$out"

grep -v -E '^[[:space:]]*(#|$)' "$list" > "$out/list.all" || true
count=$(wc -l < "$out/list.all")
if [ "$count" -eq 0 ]; then
  echo "no test was run"
  exit 1
fi
[ "$jobs" -gt "$count" ] && jobs=$count

# ONE SLOT
run_slot() {
  local slot=$1 name build seed extra log start status took verdict
  export SIM_SLOT=.$slot
  while read -r name build seed extra; do
    log="$out/$name.b$build.s$seed.log"
    start=$(date +%s)
    # shellcheck disable=SC2086
    eval "$SIM_CMD" +define+MB_TB_BUILD=$build $extra "$(printf -- "$SIM_SEED_FMT" "$seed")" "+SEED=$seed" "+TEST=$name" < /dev/null > "$log" 2>&1
    status=$?
    took=$(( $(date +%s) - start ))
    if [ $status -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
      verdict=PASS
    elif grep -qx "$name" "$known"; then
      verdict=KNOWN-FAIL
    else
      verdict=FAIL
    fi
    printf '%-10s %-32s build %s seed %-6s %4ss\n' "$verdict" "$name" "$build" "$seed" "$took"
  done < "$out/list.$slot"
}

# SLOTS
rm -f "$out"/list.[0-9]* "$out"/result.[0-9]*
awk -v n="$jobs" -v dir="$out" '{ print > (dir "/list." ((NR - 1) % n)) }' "$out/list.all"
for ((slot = 0; slot < jobs; slot++)); do
  run_slot $slot > "$out/result.$slot" &
done
wait

cat "$out"/result.[0-9]*
fail=$(cat "$out"/result.[0-9]* | grep -c '^FAIL')
ran=$(cat "$out"/result.[0-9]* | wc -l)
if [ "$ran" -ne "$count" ]; then
  echo "$count tests listed, $ran reported"
  exit 1
fi
echo "$count tests, $fail unexpected failures"
[ "$fail" -eq 0 ]
