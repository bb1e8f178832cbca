#!/usr/bin/env bash
# Test runner

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1

seed=${SEED:-1}
jobs=${JOBS:-2}
sim_timeout=${TEST_TIMEOUT:-1200}
out_root=${TESTS_OUT:-build/tests}
# Take the coverage flags from the Makefile
read -r -a coverage_flags <<< "${COVERAGE_FLAGS:-}"
read -r -a coverage_sources <<< "${COVERAGE_SOURCES:-}"
read -r -a sim_flags <<< "${SIM_FLAGS:-}"
sim_opt=${SIM_OPT:--O1}
passed=0
failed=0
failures=()

if [[ $# -eq 0 ]]; then
  echo "run_tests: no tests named"
  echo "0 passed, 1 failed"
  exit 1
fi

for spec in "$@"; do
  name=${spec%%:*}
  build=small
  if [[ $spec == *:* ]]; then
    build=${spec#*:}
  fi
  out=$out_root/$build/$name
  rm -rf "$out"
  mkdir -p "$out"
  echo "=== $name ($build build, seed $seed)"

  # Find the testbench sources
  tb=$(find dv -name "$name.sv" -print -quit)
  if [[ -z $tb ]]; then
    echo "FAIL $spec: no $name.sv under dv/"
    failed=$((failed + 1))
    failures+=("$spec")
    continue
  fi
  if [[ -f ${tb%.sv}.f ]]; then
    tb_args=(-f "${tb%.sv}.f")
  else
    tb_args=("$tb")
  fi

  # Compile with assertions on and random initial values
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -j "$jobs" "${coverage_flags[@]}" "${sim_flags[@]}" \
    -MAKEFLAGS "OPT_FAST=$sim_opt OPT_GLOBAL=$sim_opt" \
    -f "rtl/blh_lbist_$build.f" -f rtl/blh_chk.f "${tb_args[@]}" "${coverage_sources[@]}" \
    --top-module "$name" --Mdir "$out/obj" -o sim >"$out/build.log" 2>&1; then
    tail -n 20 "$out/build.log"
    echo "FAIL $spec: build failed, see $out/build.log"
    failed=$((failed + 1))
    failures+=("$spec")
    continue
  fi

  # Run from a random initial state on a fixed seed
  run_args=(+verilator+seed+"$seed" +verilator+rand+reset+2)
  if [[ ${#coverage_flags[@]} -gt 0 ]]; then
    run_args+=(+verilator+coverage+file+"$out/coverage.dat")
  fi
  timeout "$sim_timeout" "$out/obj/sim" "${run_args[@]}" 2>&1 | tee "$out/run.log"
  status=${PIPESTATUS[0]}
  if [[ $status -eq 0 ]] && grep -q '^PASS' "$out/run.log"; then
    echo "PASS $spec"
    passed=$((passed + 1))
  else
    echo "FAIL $spec: exit status $status, see $out/run.log"
    failed=$((failed + 1))
    failures+=("$spec")
  fi
done

if [[ ${#failures[@]} -gt 0 ]]; then
  echo "Failed: ${failures[*]}"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
