#!/usr/bin/env bash
# Usage: dv/coverage/coverage.sh [--out DIR] [--benches DIR] [--known FILE] [--no-run] BENCH... [-- RUNNER_ARGS]
set -uo pipefail
cd "$(dirname "$0")/../.." || exit 1
root=$PWD
here=dv/coverage
out=build/coverage benches=dv/tests known=dv/known_issues.txt run=1 names=() runner=()
while (($#)); do
  case $1 in
    --out) out=$2; shift ;;
    --benches) benches=$2; shift ;;
    --known) known=$2; shift ;;
    --no-run) run=0 ;;
    --) shift; runner=("$@"); break ;;
    *) names+=("$1") ;;
  esac
  shift
done
out=$(realpath -m "$out")
status=0
fail() { echo "coverage: FAIL $*"; status=1; }

command -v verilator_coverage >/dev/null || { echo "coverage: verilator_coverage is not on PATH" >&2; exit 1; }
# lcov 1.x ignores most of exclusions.txt
[[ $(lcov --version 2>/dev/null) =~ version\ ([0-9]+) ]] && ((BASH_REMATCH[1] >= 2)) ||
  { echo "coverage: lcov 2.x is not on PATH (apt-get install lcov)" >&2; exit 1; }
((${#names[@]})) || fail "no bench named"

# Bench runs, each from an empty folder: the cocotb rules rebuild only when a
# source is newer than the build, and would miss a file added to a list.
rel=()
mkdir -p "$out/rel"
for bench in "${names[@]}"; do
  data=$out/run/$bench/sim_build/coverage.dat
  if ((run)); then
    rm -rf "$out/run/$bench"
    makefile=$benches/$bench/Makefile
    if grep -q 'cocotb-config --makefiles' "$makefile" 2>/dev/null; then
      switch=(--include $here/bench.mk)
    elif grep -q '^COVERAGE *?=' "$makefile" 2>/dev/null; then
      switch=(--set COVERAGE=1 --set "BUILD=$out/run/$bench/sim_build")
    else
      fail "bench $bench: its Makefile has no coverage switch"; continue
    fi
    echo "coverage: running $bench"
    "${PYTHON:-python3}" dv/run_tests.py --benches "$benches" --known "$known" --out "$out/run" \
      "${switch[@]}" "${runner[@]}" "$bench" || fail "bench $bench: tests failed, see $out/run/$bench/log.txt"
  fi
  [[ -f $data ]] || { fail "bench $bench: no coverage data"; continue; }
  # Some benches name sources from the root, some by absolute path: one spelling, one lcov record
  sed "s|\x01f\x02$root/|\x01f\x02|g" "$data" > "$out/rel/$bench.dat"
  rel+=("$out/rel/$bench.dat")
done
((${#rel[@]})) || { fail "no coverage data"; exit 1; }

rm -rf "$out/annotated" "$out"/{merged.dat,merged.info,rtl.info,user.dat}
verilator_coverage --write "$out/merged.dat" --write-info "$out/merged.info" \
  --annotate "$out/annotated" "${rel[@]}" > "$out/annotate.log" || fail "verilator_coverage exited $?"

# Line and branch figures, exclusions and the 90% target are in exclusions.txt
lcov --config-file $here/exclusions.txt -a "$out/merged.info" -o "$out/rtl.info" 2>&1 \
  | grep -v '^Excluding ' | tee "$out/lcov.log"
((PIPESTATUS[0] == 0)) || fail "lcov: below target or an error, see above"
lcov --config-file /dev/null --rc branch_coverage=1 --list "$out/rtl.info" > "$out/files.txt" 2>&1 || fail "lcov --list failed"
echo "RTL files with no figure (not compiled, no coverage point, or all excluded):" \
  $(comm -23 <(find rtl -name '*.sv' ! -path 'rtl/macros/*' | sort) <(awk -F: '/^SF:/ {f = $2} /^DA:/ {print f}' "$out/rtl.info" | sort -u))

# Cover points: hits of every name listed in cover_points.txt, summed over instances
verilator_coverage --filter-type user --write "$out/user.dat" "$out/merged.dat" || fail "verilator_coverage exited $?"
awk 'NR == FNR { sub(/#.*/, ""); if ($1 != "") listed[++n] = $1; next }
     /^C / { match($0, /\001o\002[^\001\047]*/); name = substr($0, RSTART + 2, RLENGTH - 2); seen[name] = 1; hits[name] += $NF }
     END { if (!n) { print "coverage: cover_points.txt lists no cover point, so none was checked"; exit }
           for (i = 1; i <= n; i++) { p = listed[i]; printf "%-40s %s\n", p, (p in seen) ? hits[p] : "absent"; bad += !(hits[p] > 0) || p !~ /^cp_/ }
           if (bad) { printf "coverage: FAIL %d of %d cover points absent, never hit or misnamed\n", bad, n; exit 1 }
           printf "coverage: %d cover points, all hit\n", n }' \
  $here/cover_points.txt "$out/user.dat" | tee "$out/cover_points.txt"
((PIPESTATUS[0] == 0)) || status=1

echo "coverage: summary in $out/lcov.log, per file in $out/files.txt, sources in $out/annotated"
((status == 0)) || { echo "coverage: FAILED"; exit 1; }
((run)) || { echo "coverage: --no-run checked no test result, so this is no pass"; exit 1; }
echo "coverage: passed"
