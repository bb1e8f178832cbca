#!/usr/bin/env bash
# Test target runner
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1

log_dir=${TARGET_LOG_DIR:-build/logs}
slots=${TARGET_SLOTS:-4}
jobs=${TARGET_JOBS:-2}
mkdir -p "$log_dir"

# Targets named in KNOWN_FAILING are listed known issues: reported, not counted as failures
known=" ${KNOWN_FAILING:-} "

# Start the longest targets first. A fresh tree has no recorded times, so
# these names stand in for them.
heavy=(${HEAVY_TARGETS:-test-top test-top-stages test-slice-units test-slice sample-test fault-coverage galois-check})

# Targets in one serial group share outputs and run one after another in the
# order given here. galois-check creates the sample folder that the
# sample-test build log is written to, and sample-test and fault-coverage
# both synthesize the sample netlists.
serial=(${SERIAL_TARGETS:-galois-check sample-test fault-coverage})

if [[ $# -eq 0 ]]; then
  echo "run_targets: no targets named"
  echo "0 passed, 1 failed"
  exit 1
fi

# Estimate each target's run time in seconds
weight() {
  local target=$1 rank
  if [[ -f $log_dir/$target.seconds ]]; then
    cat "$log_dir/$target.seconds"
    return
  fi
  for rank in "${!heavy[@]}"; do
    if [[ ${heavy[$rank]} == "$target" ]]; then
      echo $((100000 - rank))
      return
    fi
  done
  echo 0
}

# Group the targets into lanes, keeping the serial group together
lanes=()
serial_lane=""
for target in "${serial[@]}"; do
  for named in "$@"; do
    if [[ $named == "$target" ]]; then
      serial_lane+="$target "
    fi
  done
done
for target in "$@"; do
  if [[ " ${serial[*]} " == *" $target "* ]]; then
    if [[ -n $serial_lane ]]; then
      lanes+=("$serial_lane")
      serial_lane=""
    fi
  else
    lanes+=("$target")
  fi
done

# Order the lanes by their summed weight, heaviest first
ordered=()
while read -r _ lane; do
  ordered+=("$lane")
done < <(
  for lane in "${lanes[@]}"; do
    total=0
    for target in $lane; do
      total=$((total + $(weight "$target")))
    done
    echo "$total $lane"
  done | sort -s -k1,1nr
)

# Run one target and print its verdict as soon as it is known
run_target() {
  local target=$1 start status verdict report cpu
  start=$SECONDS
  # Time the processes of the target, which bash counts once make has waited for them
  {
    TIMEFORMAT='%U %S'
    time make --no-print-directory -j "$jobs" --output-sync=target "$target" \
      > "$log_dir/$target.log" 2>&1 < /dev/null
  } 2> "$log_dir/$target.time"
  status=$?
  cpu=$(awk '{ printf "%.1f", ($1 + $2) / 60 }' "$log_dir/$target.time")
  echo "$cpu" > "$log_dir/$target.cpu"
  if [[ $status -eq 0 ]]; then
    verdict=PASS
  elif [[ $known == *" $target "* ]]; then
    verdict="FAIL (known issue)"
  else
    verdict=FAIL
  fi
  echo $((SECONDS - start)) > "$log_dir/$target.seconds"
  echo "$verdict" > "$log_dir/$target.verdict"
  report=$(grep -E '^(PASS|FAIL|\[[a-z_]+\] .*(PASS|FAIL|overhead|worst))' "$log_dir/$target.log" \
    | tail -n 20)
  if [[ $verdict != PASS ]]; then
    report+=$'\n'$(tail -n 15 "$log_dir/$target.log")
  fi
  {
    flock 9
    echo "=== $target: $verdict, $((SECONDS - start)) s, CPU $cpu min, log in $log_dir/$target.log"
    [[ -n $report ]] && printf '%s\n' "$report"
  } 9> "$log_dir/.print.lock"
}

run_lane() {
  local target
  for target in $1; do
    run_target "$target"
  done
}

# Stop every lane when the runner is interrupted
trap 'kill $(jobs -p) 2> /dev/null; exit 130' INT TERM

for target in "$@"; do
  rm -f "$log_dir/$target.verdict" "$log_dir/$target.cpu"
done

echo "run_targets: ${#ordered[@]} lanes, $slots at a time, $jobs make jobs each"
wall_start=$SECONDS
running=0
for lane in "${ordered[@]}"; do
  if ((running >= slots)); then
    wait -n
    running=$((running - 1))
  fi
  echo "--- start $lane"
  run_lane "$lane" &
  running=$((running + 1))
done
wait

# Sum the verdicts in the order the targets were named
passed=0
failed=0
known_failed=0
for target in "$@"; do
  verdict=$(cat "$log_dir/$target.verdict" 2> /dev/null || echo "FAIL (no verdict)")
  seconds=$(cat "$log_dir/$target.seconds" 2> /dev/null || echo "?")
  cpu=$(cat "$log_dir/$target.cpu" 2> /dev/null || echo "?")
  case $verdict in
    PASS) passed=$((passed + 1)) ;;
    "FAIL (known issue)") known_failed=$((known_failed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  echo "$target: $verdict, $seconds s, CPU $cpu min"
done

echo "wall time: $((SECONDS - wall_start)) s"
echo "known failing targets: $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
