#!/usr/bin/env bash
# Usage: dv/coverage/coverage.sh [--results DIR] [--out DIR] [--known FILE] BENCH...
set -uo pipefail
cd "$(dirname "$0")/../.." || exit 1
root=$PWD
here=dv/coverage
out=build/coverage results=build/test known=dv/known_issues.txt names=()
while (($#)); do
  case $1 in
    --out) out=$2; shift ;;
    --results) results=$2; shift ;;
    --known) known=$2; shift ;;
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

# Coverage files of the last make test. dv/run_tests.py writes extra.mk when
# it starts a bench, so the results and coverage file of that run are newer.
rel=()
rm -rf "$out/rel"
mkdir -p "$out/rel"
for bench in "${names[@]}"; do
  dir=$results/$bench data=$results/$bench/coverage.dat
  [[ -f $dir/extra.mk ]] || { fail "bench $bench: no run in $dir, run make test"; continue; }
  [[ -f $dir/results.xml && $dir/results.xml -nt $dir/extra.mk ]] ||
    { fail "bench $bench: no results file from its last run"; continue; }
  [[ -f $data && $data -nt $dir/extra.mk ]] ||
    { fail "bench $bench: no coverage file from its last run (a build without coverage is not rebuilt: remove it)"; continue; }
  # A failed test that is not a known issue fails the check as it fails make test
  "${PYTHON:-python3}" - "$dir/results.xml" "$known" "$bench" <<'PY' || fail "bench $bench: tests failed, see $dir/log.txt"
import sys, xml.etree.ElementTree as ET
results, known, bench = sys.argv[1:]
listed = {tuple(line.split("#")[0].split(None, 2)[:2]) for line in open(known) if line.split("#")[0].strip()}
cases = list(ET.parse(results).getroot().iter("testcase"))
bad = [case.get("name") for case in cases
       if (case.find("failure") is not None or case.find("error") is not None) and (bench, case.get("name")) not in listed]
for name in bad:
    print(f"coverage: failed test {bench} {name}")
sys.exit(1 if bad or not cases else 0)
PY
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

# Cover points: hits of every name listed in cover_points.txt, summed over
# instances. A point that no test reaches yet stays listed, and a line
# "coverage <point> <reason>" in the known issues keeps it from failing the
# check, as a known failing test does.
verilator_coverage --filter-type user --write "$out/user.dat" "$out/merged.dat" || fail "verilator_coverage exited $?"
awk 'FILENAME == ARGV[1] { sub(/#.*/, ""); if ($1 == "coverage" && $2 != "") known[$2] = 1; next }
     FILENAME == ARGV[2] { sub(/#.*/, ""); if ($1 != "") listed[++n] = $1; next }
     /^C / { match($0, /\001o\002[^\001\047]*/); name = substr($0, RSTART + 3, RLENGTH - 3); seen[name] = 1; hits[name] += $NF }
     END { if (!n) { print "coverage: cover_points.txt lists no cover point, so none was checked"; exit 1 }
           for (i = 1; i <= n; i++) {
             p = listed[i]; hit = hits[p] > 0 && p ~ /^cp_/
             note = (!hit && (p in known)) ? "  (known issue, not counted below)" : ((hit && (p in known)) ? "  (hit, so its known-issues line can go)" : "")
             printf "%-40s %s%s\n", p, (p in seen) ? hits[p] : "absent", note
             bad += !hit && !(p in known); open += !hit && (p in known) }
           if (bad) { printf "coverage: FAIL %d of %d cover points absent, never hit or misnamed\n", bad, n; exit 1 }
           printf "coverage: %d cover points, %d hit, %d listed as known issues\n", n, n - open, open }' \
  "$known" $here/cover_points.txt "$out/user.dat" | tee "$out/cover_points.txt"
((PIPESTATUS[0] == 0)) || status=1

echo "coverage: summary in $out/lcov.log, per file in $out/files.txt, sources in $out/annotated"
((status == 0)) || { echo "coverage: FAILED"; exit 1; }
echo "coverage: passed"
