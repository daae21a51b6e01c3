#!/usr/bin/env bash
# Builds and checks the Murphi models of the cache protocol with rumur.
# Usage: model/run.sh [faults] [MODEL...]
#   faults  also checks copies with a planted fault, each of which must fail
#   MODEL   checks only the models named (train_msgs, say) and their faults
# BUILD_DIR sets the work folder (default build/model under the repository),
# MODEL_THREADS the verifier's threads (default: every core).
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
build=${BUILD_DIR:-$root/build/model}
limit=300
threads=${MODEL_THREADS:-0}
status=0

faults=no
if [ "${1:-}" = "faults" ]; then
  faults=yes
  shift
fi
models=" $* "

mkdir -p "$build"

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found"
    exit 1
  fi
done

# wanted SOURCE: the model is one of those named, or none was named
wanted() {
  [ "$models" = "  " ] || [[ $models == *" $(basename "$1" .m) "* ]]
}

# check NAME SOURCE EXPECT: EXPECT is pass or fail
check() {
  local name=$1 source=$2 expect=$3
  local log=$build/$name.log
  local start end rc result

  if ! rumur --quiet --threads "$threads" --output "$build/$name.c" "$source" > "$log" 2>&1; then
    echo "FAIL: $name: rumur could not build the verifier (see $log)"
    status=1
    return
  fi
  if ! cc -std=gnu11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >> "$log" 2>&1; then
    echo "FAIL: $name: the verifier did not compile (see $log)"
    status=1
    return
  fi

  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$log" 2>&1
  rc=$?
  end=$(date +%s)

  if [ "$rc" -eq 124 ]; then
    echo "FAIL: $name: ran past $limit s"
    status=1
    return
  fi
  if grep -q "No error found" "$log" && [ "$rc" -eq 0 ]; then
    result=pass
  elif grep -q "error(s) found" "$log" && [ "$rc" -ne 0 ]; then
    result=fail
  else
    echo "FAIL: $name: no verdict in the verifier output (exit $rc, see $log)"
    status=1
    return
  fi

  local states steps
  states=$(grep -Eo "[0-9]+ states, [0-9]+ rules fired" "$log" | tail -n 1)
  if [ "$result" = fail ]; then
    # rules in the error trace after its start state
    steps=$(grep -c '^Rule .* fired\.$' "$log")
    states="$states; error trace of $steps rules"
  fi
  if [ "$result" = "$expect" ]; then
    echo "ok: $name: ${result}ed as expected in $((end - start)) s ($states)"
  else
    echo "FAIL: $name: ${result}ed, expected to $expect (see $log)"
    grep -A 2 "error trace for" "$log" | tail -n 1
    status=1
  fi
}

# fault NAME SOURCE OLD NEW: a copy of SOURCE with line OLD replaced by NEW
fault() {
  local name=$1 source=$2 old=$3 new=$4
  local copy=$build/$name.m
  wanted "$source" || return 0
  if ! grep -qF -- "$old" "$source"; then
    echo "FAIL: $name: the line to change is not in $(basename "$source")"
    status=1
    return
  fi
  OLD="$old" NEW="$new" awk '{ if ($0 == ENVIRON["OLD"]) print ENVIRON["NEW"]; else print }' \
    "$source" > "$copy"
  if cmp -s "$source" "$copy"; then
    echo "FAIL: $name: the fault changed nothing"
    status=1
    return
  fi
  check "$name" "$copy" fail
}

for name in $models; do
  if [ ! -f "$here/$name.m" ]; then
    echo "FAIL: $name: no such model"
    status=1
  fi
done

for name in cache_msgs cache_pipe hint_msgs hint_pipe train_msgs; do
  if wanted "$name"; then
    check "$name" "$here/$name.m" pass
  fi
done

if [ "$faults" = yes ]; then
  fault fault_victim_filling "$here/cache_msgs.m" \
    "        if !line[w].valid & !line[w].filling then" \
    "        if !line[w].valid then"
  fault fault_generation_wrap "$here/cache_msgs.m" \
    "    & !about_to_wrap(m)" \
    "    & true"
  fault fault_short_window "$here/cache_pipe.m" \
    "  NFWD: NSTAGE + 1; -- decisions made after the read and not yet written" \
    "  NFWD: NSTAGE;"
  fault fault_merge_after_release "$here/cache_pipe.m" \
    "      if (mshr[m].st = M_WAIT | mshr[m].st = M_FILL | mshr[m].st = M_ERR & !mshr[m].tag_done)" \
    "      if (mshr[m].st = M_WAIT | mshr[m].st = M_FILL | mshr[m].st = M_LAND | mshr[m].st = M_ERR & !mshr[m].tag_done)"
  fault fault_victim_outside_mask "$here/cache_pipe.m" \
    "            candidates[w] := mask[w] & !old_filling[w];" \
    "            candidates[w] := !old_filling[w];"
  fault fault_hint_below_reserve "$here/hint_msgs.m" \
    "    elsif free_count() > RESERVE then" \
    "    elsif free_count() > 0 then"
  fault fault_hint_merge_after_fill "$here/hint_pipe.m" \
    "      if (mshr[m].st = M_WAIT | mshr[m].st = M_FILL | mshr[m].st = M_ERR & !mshr[m].tag_done)" \
    "      if (mshr[m].st = M_WAIT | mshr[m].st = M_FILL | mshr[m].st = M_LAND & mshr[m].hint | mshr[m].st = M_ERR & !mshr[m].tag_done)"
  fault fault_walk_before_response "$here/train_msgs.m" \
    "  job = J_ENDED" \
    "  job = J_ENDED | job = J_OUT"
  fault fault_walk_skips_filling "$here/train_msgs.m" \
    "      if line[w].valid & line[w].filling then" \
    "      if false then"
  fault fault_walk_full_sectors_only "$here/train_msgs.m" \
    "  return overlap = FULL | overlap = PART;" \
    "  return overlap = FULL;"
  fault fault_failed_write_not_bad "$here/train_msgs.m" \
    "  coherent := !bad;" \
    "  coherent := true;"
  fault fault_repair_without_invalidate "$here/train_msgs.m" \
    "  job = J_CLEARED" \
    "  job = J_REWRITTEN"
fi

exit $status
