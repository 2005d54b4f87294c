#!/usr/bin/env bash
# Run from the repository root.
set -u -o pipefail

BUILD=build/formal
RUN_LIMIT=480  # seconds for any one proof run

# PROOF RUNS
# Each row gives the sby file, its task, the properties it proves and how.
# The longest runs come first, so that two run slots finish close together.
PROOFS=(
  "hb_ingress_trk|bmc|b_once b_lost b_order b_after_pieces bq_per_burst epoch_table beat_once beat_lost|bounded, depth ING_DEPTH (smtbmc bitwuzla) at 4 entries, 2 lines, 2 windows, 2 IDs per port"
  "hb_ingress_trk|cover|decerr_b_checked good_b_checked multi_piece_b_checked piece_checked beat_delivered|reached by cover traces within depth ING_DEPTH (smtbmc bitwuzla) at 4 entries, 2 lines, 2 windows, 2 IDs per port"
  "hb_lb_snoop|cover|refill_after_take writeback_after_refill|reached by a cover trace within depth 24 (smtbmc yices) at 2 lines, 4 entries, 2 windows, 2 IDs per port"
  "hb_tracker|full|order once lost port poison place data progress report|bounded, depth 10 (smtbmc yices) at 32 entries, 32 lines, 16 IDs per port"
  "hb_lb_snoop|prove|unique_owner writeback_owned no_writeback_taken cr_bound_lines line_state_legal line_class own_open own_out wr_open wr_out grant_match snoop_capture cr_wait line_copies|unbounded (k-induction, smtbmc yices, depth 3) at 2 lines, 4 entries, 2 windows, 2 IDs per port"
  "hb_lb_snoop|prove4|unique_owner writeback_owned no_writeback_taken cr_bound_lines line_state_legal line_class own_open own_out wr_open wr_out grant_match snoop_capture cr_wait line_copies|unbounded (k-induction, smtbmc yices, depth 3) at 4 lines, 4 entries, 2 windows, 2 IDs per port"
  "hb_tracker|small|order once lost port poison place data progress report|unbounded (abc pdr) at 4 entries, 4 lines, 4 IDs per port"
  "hb_snoop_bound||cr_bound cr_for_snoop|unbounded (abc pdr) at 4 lines"
  "hb_apply_bound||apply_bound apply_step|unbounded (k-induction, smtbmc yices) at 2 windows"
  "hb_apply_close||switch_held switch_ports|unbounded (abc pdr) at 2 windows"
  "hb_ace_read_id||unknown_id_logged unknown_id_no_fill|unbounded (abc pdr) at 4 lines, 4 read slots"
  "hb_ace_write_id||unknown_b_id_logged unknown_b_id_no_response|unbounded (abc pdr) at 4 lines"
)

for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    exit 1
  fi
done

rm -rf "$BUILD"
mkdir -p "$BUILD"

sby_depth() {
  awk '$1 == "depth" {print $2; exit}' "dv/formal/$1.sby"
}

run_name() {
  if [ -n "$2" ]; then echo "$1_$2"; else echo "$1"; fi
}

# RUNS
# Two runs at a time, so the whole set fits a two-core machine.
start=$(date +%s)
running=0
for row in "${PROOFS[@]}"; do
  IFS='|' read -r sby_base task _ _ <<< "$row"
  name=$(run_name "$sby_base" "$task")
  # Each run gets its own work folder. Runs of one sby file under a shared
  # prefix share one status database, which two runs at once can corrupt.
  TMPDIR=/tmp timeout "$RUN_LIMIT" sby -f -d "$BUILD/$name" "dv/formal/$sby_base.sby" $task \
    > "$BUILD/$name.log" 2>&1 &
  running=$((running + 1))
  if [ "$running" -ge 2 ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait
elapsed=$(($(date +%s) - start))

# RESULTS
run_status() {
  local status_file="$BUILD/$1/status"
  if [ -f "$status_file" ]; then
    awk '{print $1; exit}' "$status_file"
  else
    echo ERROR
  fi
}

failures=0

# An unconnected input of a unit under proof would be a free variable, so a
# harness that misses a port fails here rather than proving a weaker design.
if grep -H "input port '.*' has no connection" "$BUILD"/*/model/design.log; then
  echo "formal: a harness leaves a unit input unconnected"
  failures=$((failures + 1))
fi

for row in "${PROOFS[@]}"; do
  IFS='|' read -r sby_base task properties method <<< "$row"
  name=$(run_name "$sby_base" "$task")
  status=$(run_status "$name")
  method=${method/ING_DEPTH/$(sby_depth hb_ingress_trk)}
  for property in $properties; do
    if grep -aq "failed assertion [a-z_]*\.${property}_ap" "$BUILD/$name.log"; then
      echo "formal $name $property: FAILED, counterexample in $BUILD/$name"
      failures=$((failures + 1))
    elif [ "$status" = PASS ]; then
      echo "formal $name $property: proved, $method"
    else
      echo "formal $name $property: FAILED ($status, undecided)"
      failures=$((failures + 1))
    fi
  done
done

echo "formal: $elapsed s"
if [ "$failures" -ne 0 ]; then
  echo "formal: $failures properties not proved, see $BUILD"
  exit 1
fi
