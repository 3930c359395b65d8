#!/usr/bin/env bash
# lint or elab over shipped builds; one verdict line each, then a tally
set -uo pipefail
cd "$(dirname "$0")/.."
mode=$1
shift
out=build/$mode
mkdir -p "$out"
passed=0
failed=0

verdict() {
  if [ "$2" -eq 0 ]; then
    echo "PASS  $mode:$1"
    passed=$((passed + 1))
  else
    echo "FAIL  $mode:$1 ($3)"
    failed=$((failed + 1))
  fi
}

require() {
  for tool in "$@"; do
    if ! command -v "$tool" >/dev/null; then
      echo "FAIL  $mode: $tool not found"
      echo "0 passed, 1 failed"
      exit 1
    fi
  done
}

macro_libs=$(ls "${FLOW_HOME:-/opt/orfs/flow}"/platforms/asap7/lib/NLDM/fake*.lib 2>/dev/null | tr '\n' ' ')
jobs=${JOBS:-$(nproc 2>/dev/null || echo 2)}

# one background check per build, at most $jobs at a time, verdicts in build order
run_all() {
  local step=$1
  shift
  local pids=()
  for build in "$@"; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    "$step" "$build" &
    pids+=("$!")
  done
  local index=0
  for build in "$@"; do
    wait "${pids[$index]}"
    local status=$?
    if [ "$mode" = lint ]; then
      verdict "$build:verilator" $((status & 1)) "$out/$build.verilator.log"
      verdict "$build:slang" $((status & 2)) "$out/$build.slang.log"
    else
      verdict "$build:yosys" "$status" "$out/$build.yosys.log"
    fi
    index=$((index + 1))
  done
}

lint_build() {
  local status=0
  verilator --lint-only -Wall -f rtl/nzc_macros.f -f "rtl/$1.f" -f rtl/nzc_sva.f \
    rtl/nzc_lint.vlt --top-module nzc_top >"$out/$1.verilator.log" 2>&1 || status=1
  slang -Werror -f rtl/nzc_macros.f -f "rtl/$1.f" -f rtl/nzc_sva.f --top nzc_top \
    >"$out/$1.slang.log" 2>&1 || status=$((status | 2))
  return $status
}

elab_build() {
  local step="read_slang -f rtl/$1.f --top nzc_top; hierarchy -check -top nzc_top; proc; "
  step+="flatten; opt_clean; check -assert; "
  step+="select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr"
  timeout 1800 yosys -q -l "$out/$1.yosys.log" -p "$liberty$step" >/dev/null 2>&1
}

case $mode in
  lint)
    require verilator slang
    run_all lint_build "$@"
    ;;
  elab)
    require yosys
    [ -n "$macro_libs" ] || { echo "FAIL  elab: ASAP7 macro libraries not found"; exit 1; }
    liberty=""
    for lib in $macro_libs; do liberty+="read_liberty -lib $lib; "; done
    run_all elab_build "$@"
    ;;
  *)
    echo "usage: $0 lint|elab BUILD..."
    exit 2
    ;;
esac

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
