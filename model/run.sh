#!/bin/sh
# Build and check every Murphi model, then check that each planted fault is found.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/model
limit=300
threads=2
failed=0
mkdir -p "$build/mutants"

# CHECK ONE VERIFIER
# $1 name, $2 model file, $3 "pass" or "fail" expected
check() {
  name=$1
  model=$2
  expect=$3
  log=$build/$name.log
  if ! rumur --quiet --threads $threads --output "$build/$name.c" "$model"; then
    echo "FAIL $name: rumur"
    failed=1
    return
  fi
  if ! gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
    echo "FAIL $name: gcc"
    failed=1
    return
  fi
  start=$(date +%s)
  timeout $limit "$build/$name" > "$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$log" | tail -n 1)
  if [ $rc -eq 124 ]; then
    echo "FAIL $name: no result within $limit s"
    failed=1
  elif [ "$expect" = pass ] && [ $rc -eq 0 ] && grep -q "No error found" "$log"; then
    echo "PASS $name: $states states, $seconds s"
  elif [ "$expect" = fail ] && [ $rc -ne 0 ] && grep -q "error(s) found" "$log"; then
    echo "PASS $name: fault found ($(grep -m 1 -E 'failed|violated|Assertion' "$log" | sed 's/^[[:space:]]*//'))"
  else
    echo "FAIL $name: exit $rc, see $log"
    failed=1
  fi
}

# PLANTED FAULT
# $1 name, $2 model, then pairs of exact text and replacement
mutant() {
  name=$1
  copy=$build/mutants/$name.m
  cp "$root/model/$2.m" "$copy"
  shift 2
  while [ $# -ge 2 ]; do
    OLD=$1 NEW=$2 perl -0pi -e 's/\Q$ENV{OLD}\E/$ENV{NEW}/ or die "text not found\n"' "$copy" \
      || { echo "FAIL $name: text not found"; failed=1; return; }
    shift 2
  done
  check "$name" "$copy" fail
}

# MODELS
for model in "$root"/model/*.m; do
  check "$(basename "$model" .m)" "$model" pass
done

# REVIEW FINDINGS WITHOUT THEIR FIXES
mutant o1_lost_wakeup pipeline \
  '    replay[s].awake := pass.blockerGone;' \
  '    replay[s].awake := false;'
mutant release_not_seen_in_p1 pipeline \
  '  if pass.stage >= 1 & pass.blocker = b' \
  '  if pass.stage >= 2 & pass.blocker = b'
mutant o3_atomic_keeps_requester coherence \
  "  elsif kind = Atomic then
    SnoopHolders(l, SnpInvalid, false);" \
  "  elsif kind = Atomic then
    SnoopHolders(l, SnpInvalid, true);"
mutant o4_merged_grant_e coherence \
  'if many | OtherListed(c, l) then' \
  'if OtherListed(c, l) then'
mutant o5_dropped_writeback_listed coherence \
  '    RemoveHolder(c, l);
    FreeIfEmpty(l);
    SendAck(c, l, WriteBack);' \
  '    if OwnedByCore(l) then RemoveHolder(c, l); endif;
    FreeIfEmpty(l);
    SendAck(c, l, WriteBack);'
mutant l2_swap_of_held_line coherence \
  '& (!ways[w].valid | (!Busy(ways[w].line) & !OwnedByCore(ways[w].line)))' \
  '& (!ways[w].valid | true)'
mutant forward_by_row pipeline \
  '  return e.line = l;' \
  '  return true;'
mutant scrub_without_hazard pipeline \
  '  SCRUB: false;' \
  '  SCRUB: true; ' \
  '  return (scrub.state = ScrubReading | scrub.state = ScrubCorrecting) & scrub.line = l;' \
  '  return false;'
mutant mram_hit_without_hazard pipeline \
  '           reads[s].valid & reads[s].purpose = ForHit & reads[s].line = l' \
  '           false'

exit $failed
