#!/bin/sh
# Build and check every Murphi model, then check that each planted fault is found.
# Names given as arguments run only those checks.
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/model
limit=300
threads=2
set_bytes=268435456
failed=0
only=" $* "
mkdir -p "$build/mutants" "$build/variants"

# CHECK ONE VERIFIER
# $1 name, $2 model file, $3 "pass" or "fail" expected
check() {
  name=$1
  model=$2
  expect=$3
  log=$build/$name.log
  case $only in
    "  ") ;;
    *" $name "*) ;;
    *) return ;;
  esac
  if ! rumur --quiet --threads $threads --pack-state off --set-capacity $set_bytes \
       --output "$build/$name.c" "$model"; then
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
    echo "PASS $name: fault found ($(grep -m 1 -E 'failed|violated|Assertion|deadlock' "$log" | sed 's/^[[:space:]]*//'))"
  else
    echo "FAIL $name: exit $rc, see $log"
    failed=1
  fi
}

# COPY WITH REPLACEMENTS
# $1 name, $2 folder, $3 model, then pairs of exact text and replacement
edit() {
  copy=$build/$2/$1.m
  cp "$root/model/$3.m" "$copy" || return 1
  shift 3
  while [ $# -ge 2 ]; do
    OLD=$1 NEW=$2 perl -0pi -e 's/\Q$ENV{OLD}\E/$ENV{NEW}/ or die "text not found\n"' "$copy" \
      || return 1
    shift 2
  done
}

# PLANTED FAULT
# $1 name, $2 model, then pairs of exact text and replacement
mutant() {
  name=$1
  shift
  if ! edit "$name" mutants "$@"; then
    echo "FAIL $name: text not found"
    failed=1
    return
  fi
  check "$name" "$build/mutants/$name.m" fail
}

# OTHER CONFIGURATION
# $1 name, $2 model, then pairs of constant text and replacement
variant() {
  name=$1
  shift
  if ! edit "$name" variants "$@"; then
    echo "FAIL $name: text not found"
    failed=1
    return
  fi
  check "$name" "$build/variants/$name.m" pass
}

# MODELS
for model in "$root"/model/*.m; do
  check "$(basename "$model" .m)" "$model" pass
done

# PIPELINE CONFIGURATIONS
variant pipeline_queue2 pipeline \
  '  QUEUE_SLOTS: 1; ' '  QUEUE_SLOTS: 2; ' \
  '  MIGRATION: true; ' '  MIGRATION: false;'
variant pipeline_migration_scrub pipeline \
  '  REQUESTERS: 2;' '  REQUESTERS: 1;' \
  '  SCRUB: false; ' '  SCRUB: true;  '
variant pipeline_back_invalidation pipeline \
  '  QUEUE_SLOTS: 1; ' '  QUEUE_SLOTS: 2; ' \
  '  MIGRATION: true; ' '  MIGRATION: false;' \
  '  BACK_INVALIDATION: false; ' '  BACK_INVALIDATION: true;  ' \
  '  DIRTY_ANSWERS: true; ' '  DIRTY_ANSWERS: false;'
variant pipeline_migration_back_invalidation pipeline \
  '  REQUESTERS: 2;' '  REQUESTERS: 1;' \
  '  BACK_INVALIDATION: false; ' '  BACK_INVALIDATION: true;  '
variant pipeline_scrub_back_invalidation pipeline \
  '  REQUESTERS: 2;' '  REQUESTERS: 1;' \
  '  MIGRATION: true; ' '  MIGRATION: false;' \
  '  SCRUB: false; ' '  SCRUB: true;  ' \
  '  BACK_INVALIDATION: false; ' '  BACK_INVALIDATION: true;  '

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
  '  return mshr.state != MshrFree & mshr.line = l;' \
  '  return mshr.state != MshrFree & mshr.line = l & mshr.kind != ScrubMshr;'
mutant mram_hit_without_hazard pipeline \
  '           reads[s].valid & reads[s].purpose = ForHit & reads[s].line = l' \
  '           false'
mutant demotion_state_from_buffer pipeline \
  '  ways[1].exclusive := exclusive[v].valid;' \
  '  ways[1].exclusive := false;'
mutant scrub_over_back_invalidation pipeline \
  '  REQUESTERS: 2;' '  REQUESTERS: 1;' \
  '  MIGRATION: true; ' '  MIGRATION: false;' \
  '  SCRUB: false; ' '  SCRUB: true;  ' \
  '  BACK_INVALIDATION: false; ' '  BACK_INVALIDATION: true;  ' \
  '        mshr.superseded := true;' \
  '        mshr.superseded := false;'

# DELIBERATE MIGRATION FAULTS
mutant victim_in_busy_way pipeline \
  '  if ways[w].reserved | BusyWay(w) then' \
  '  if ways[w].reserved then'
mutant swap_commit_from_start_copy pipeline \
  '    coldDirty: boolean;
' \
  '    coldDirty: boolean;
    start: array[Way] of WayEntry;
' \
  '  IssueRead(ForMigration, h);' \
  '  migration.start := ways;
  IssueRead(ForMigration, h);' \
  '  held := ways[0];
  ways[0] := ways[1];' \
  '  held := migration.start[0];
  ways[0] := migration.start[1];'

exit $failed
