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

case $mode in
  lint)
    require verilator slang
    for build in "$@"; do
      log=$out/$build.verilator.log
      verilator --lint-only -Wall -f rtl/nzc_macros.f -f "rtl/$build.f" -f rtl/nzc_sva.f \
        rtl/nzc_lint.vlt --top-module nzc_top >"$log" 2>&1
      verdict "$build:verilator" $? "$log"
      log=$out/$build.slang.log
      slang -Werror -f rtl/nzc_macros.f -f "rtl/$build.f" -f rtl/nzc_sva.f --top nzc_top >"$log" 2>&1
      verdict "$build:slang" $? "$log"
    done
    ;;
  elab)
    require yosys
    [ -n "$macro_libs" ] || { echo "FAIL  elab: ASAP7 macro libraries not found"; exit 1; }
    script=""
    pids=()
    for lib in $macro_libs; do script+="read_liberty -lib $lib; "; done
    for build in "$@"; do
      step="read_slang -f rtl/$build.f --top nzc_top; hierarchy -check -top nzc_top; proc; "
      step+="flatten; opt_clean; check -assert; "
      step+="select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr"
      timeout 1800 yosys -q -l "$out/$build.yosys.log" -p "$script$step" >/dev/null 2>&1 &
      pids+=("$!")
    done
    index=0
    for build in "$@"; do
      wait "${pids[$index]}"
      verdict "$build:yosys" $? "$out/$build.yosys.log"
      index=$((index + 1))
    done
    ;;
  *)
    echo "usage: $0 lint|elab BUILD..."
    exit 2
    ;;
esac

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
