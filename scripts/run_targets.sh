#!/usr/bin/env bash
# Test target runner
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
mkdir -p build/logs

# Targets named in KNOWN_FAILING are listed known issues: reported, not counted as failures
known=" ${KNOWN_FAILING:-} "
passed=0
failed=0
known_failed=0
summary=()

for target in "$@"; do
  echo "=== $target"
  start=$SECONDS
  if make --no-print-directory "$target" > "build/logs/$target.log" 2>&1; then
    verdict=PASS
    passed=$((passed + 1))
  elif [[ $known == *" $target "* ]]; then
    verdict="FAIL (known issue)"
    known_failed=$((known_failed + 1))
  else
    verdict=FAIL
    failed=$((failed + 1))
  fi
  grep -E '^(PASS|FAIL|\[[a-z_]+\] .*(PASS|FAIL|overhead|worst))' "build/logs/$target.log" | tail -n 20
  [[ $verdict == PASS ]] || tail -n 15 "build/logs/$target.log"
  summary+=("$target: $verdict, $((SECONDS - start)) s")
  echo "$target: $verdict"
done

printf '%s\n' "${summary[@]}"
echo "known failing targets: $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
