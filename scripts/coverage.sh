#!/usr/bin/env bash
set -u
cov=build/cov
list=dv/tests/cases/regression.list
known=dv/tests/cases/known_failures.list
exclusions=dv/coverage_exclusions.txt
target=90

# EXCLUSIONS
# Each exclusion is found by the text of its anchor line, before any build or
# run, so an entry that no longer fits the source stops the script at once.
mkdir -p "$cov"
resolved="$cov/exclusions.resolved"
if ! awk -v excl="$exclusions" '
  function fail(message) {
    print "coverage: " excl " line " row_number ": " message > "/dev/stderr"
    bad = 1
  }
  BEGIN {
    while ((got = (getline row < excl)) > 0) {
      row_number++
      if (row ~ /^[ \t]*(#|$)/) continue
      if (!match(row, /^[^ \t"]+[ \t]+"[^"]+"[ \t]+[-+]?[0-9]+\.\.[-+]?[0-9]+[ \t]+[^ \t]/)) {
        fail("unparsed line: " row)
        continue
      }
      file = row
      sub(/[ \t].*/, "", file)
      rest = substr(row, index(row, "\"") + 1)
      anchor = substr(rest, 1, index(rest, "\"") - 1)
      rest = substr(rest, index(rest, "\"") + 1)
      sub(/^[ \t]+/, "", rest)
      span = rest
      sub(/[ \t].*/, "", span)
      reason = rest
      sub(/^[^ \t]+[ \t]+/, "", reason)
      split(span, offset, /\.\./)
      first = offset[1] + 0
      last = offset[2] + 0
      if (first > 0 || last < 0) {
        fail("range " span " does not hold its anchor line")
        continue
      }

      # Anchor lines compare whole, with leading and trailing blanks ignored
      matches = 0
      line = 0
      while ((got_line = (getline text < file)) > 0) {
        line++
        sub(/^[ \t]+/, "", text)
        sub(/[ \t\r]+$/, "", text)
        if (text == anchor) {
          matches++
          at = line
        }
      }
      close(file)
      if (got_line < 0) fail("cannot read " file)
      else if (matches == 0) fail("anchor matches no line of " file ": \"" anchor "\"")
      else if (matches > 1) fail("anchor matches " matches " lines of " file ": \"" anchor "\"")
      else if (at + first < 1 || at + last > line) fail("range " span " runs past the ends of " file)
      else print file, at + first, at + last, reason
    }
    if (got < 0) {
      print "coverage: cannot read " excl > "/dev/stderr"
      bad = 1
    }
    exit bad
  }' > "$resolved"; then
  echo "coverage: exclusions do not fit the source"
  exit 1
fi
while read -r file first last reason; do
  echo "exclusion $file $first-$last: $reason"
done < "$resolved"

# BUILDS
# The test build carries the coverage points, so the benches of make test are
# used as they are and rebuilt only when a source is newer.
benches="build/tb/tb_top build/unit_tracker/tb_tracker build/unit_line_buffer/tb_line_buffer"
stale=0
for bin in $benches; do
  if [ ! -x "$bin" ] || ! grep -qs '^VM_COVERAGE = 1' "$(dirname "$bin")"/*_classes.mk ||
    [ -n "$(find rtl dv -newer "$bin" -type f -print -quit)" ]; then
    stale=1
  fi
done
if [ $stale -eq 1 ] && ! make test-build; then
  echo "coverage: build failed"
  exit 1
fi

# RUNS
rm -rf "$cov/dat" "$cov/logs"
mkdir -p "$cov/dat" "$cov/logs"

run_one() {
  local bench=$1 test=$2 seed=$3 cov=$4
  local bin="build/$bench/tb_${bench#unit_}"
  [ "$bench" = tb ] && bin=build/tb/tb_top
  local name="${bench}_${test}_${seed}"
  local earlier="build/logs/$name"

  # A passing run of make test on the same binary has its data already.
  if [ "$earlier.dat" -nt "$bin" ] && [ "$earlier.log" -nt "$bin" ] &&
    grep -q "^TEST PASSED $test" "$earlier.log" && ! grep -q "^TEST FAILED" "$earlier.log"; then
    cp "$earlier.dat" "$cov/dat/$name.dat"
    cp "$earlier.log" "$cov/logs/$name.log"
    echo "PASS $bench $test $seed"
    return
  fi

  timeout 600 "$bin" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$cov/dat/$name.dat" > "$cov/logs/$name.log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^TEST PASSED $test" "$cov/logs/$name.log" &&
    ! grep -q "^TEST FAILED" "$cov/logs/$name.log"; then
    echo "PASS $bench $test $seed"
  else
    echo "FAIL $bench $test $seed"
  fi
}
export -f run_one

results=$(grep -v '^\s*#' "$list" | grep -v '^\s*$' |
  awk '{ if (NF == 2) print "tb", $1, $2; else print $1, $2, $3 }' |
  xargs -P "${JOBS:-$(nproc)}" -L 1 bash -c 'run_one "$0" "$1" "$2" '"$cov")

status=0
failed=0
while read -r verdict bench test seed; do
  [ "$verdict" = FAIL ] || continue
  if grep -qE "^$bench +$test +$seed( |$)" "$known" 2>/dev/null ||
    { [ "$bench" = tb ] && grep -qE "^$test +$seed( |$)" "$known" 2>/dev/null; }; then
    echo "run failed, listed as known: $bench $test $seed"
  else
    echo "run failed: $bench $test $seed ($cov/logs/${bench}_${test}_${seed}.log)"
    failed=$((failed + 1))
  fi
done <<< "$results"
echo "runs: $(grep -c '^PASS' <<< "$results") passed, $(grep -c '^FAIL' <<< "$results") failed"
[ "$failed" -eq 0 ] || status=1

# MERGE
if ! verilator_coverage --write "$cov/merged.dat" "$cov"/dat/*.dat > "$cov/merge.log" 2>&1 ||
  ! verilator_coverage --write-info "$cov/merged.info" "$cov/merged.dat" >> "$cov/merge.log" 2>&1; then
  cat "$cov/merge.log"
  echo "coverage: merge failed"
  exit 1
fi

# LINES AND BRANCHES
# Every DA record of the RTL files is one source line with at least one line or
# block point, covered when any of its points was hit. Every BRDA record is one
# arm of an if or case, covered when its count is nonzero. Points inside an
# excluded range are left out of both counts.
echo "method: lcov export of the merged data (verilator_coverage --write-info), rtl/*.sv only,"
echo "method: lines are DA records, branches are BRDA arms, exclusions from $exclusions by anchor text"
figures=$(awk -v resolved="$resolved" -v root="$PWD/" '
  BEGIN {
    while ((getline row < resolved) > 0) {
      split(row, f, " ")
      n_ex++; ex_file[n_ex] = f[1]; ex_lo[n_ex] = f[2]; ex_hi[n_ex] = f[3]
    }
  }
  function excluded(file, line, kind,   i, hit) {
    for (i = 1; i <= n_ex; i++)
      if (file == ex_file[i] && line >= ex_lo[i] && line <= ex_hi[i]) { ex_points[i, kind]++; hit = 1 }
    return hit
  }
  /^SF:/ { file = substr($0, 4); sub("^" root, "", file); rtl = (file ~ /^rtl\/.*\.sv$/) }
  /^DA:/ && rtl {
    split(substr($0, 4), d, ",")
    if (excluded(file, d[1], "lines")) { ex_lines++; next }
    lines++; if (d[2] > 0) lines_hit++
    else miss[file] = miss[file] " " d[1]
  }
  /^BRDA:/ && rtl {
    split(substr($0, 6), b, ",")
    if (excluded(file, b[1], "branches")) { ex_branches++; next }
    branches++; if (b[4] != "-" && b[4] > 0) branches_hit++
    else bmiss[file] = bmiss[file] " " b[1]
  }
  END {
    if (lines == 0 || branches == 0) { print "error"; exit }
    printf "coverage: lines %.1f%% (%d of %d) branches %.1f%% (%d of %d) excluded lines %d branches %d\n",
      100 * lines_hit / lines, lines_hit, lines, 100 * branches_hit / branches, branches_hit, branches,
      ex_lines, ex_branches
    for (name in miss) print "uncovered lines " name ":" miss[name] > "/dev/stderr"
    for (name in bmiss) print "uncovered branches " name ":" bmiss[name] > "/dev/stderr"
    for (i = 1; i <= n_ex; i++) {
      printf "excluded %s %d-%d: %d lines %d branches\n", ex_file[i], ex_lo[i], ex_hi[i],
        ex_points[i, "lines"], ex_points[i, "branches"]
      if (ex_points[i, "lines"] + ex_points[i, "branches"] == 0)
        print "empty exclusion " ex_file[i] " " ex_lo[i] "-" ex_hi[i] > "/dev/stderr"
    }
    printf "figures %.1f %.1f\n", 100 * lines_hit / lines, 100 * branches_hit / branches
  }' "$cov/merged.info" 2> "$cov/uncovered.txt")
if [ "$figures" = error ] || [ -z "$figures" ]; then
  echo "coverage: no RTL line or branch points in the merged data"
  exit 1
fi
grep -v '^figures' <<< "$figures"
read -r _ line_pct branch_pct <<< "$(grep '^figures' <<< "$figures")"
echo "coverage: lines ${line_pct}% branches ${branch_pct}% (target ${target}%), misses in $cov/uncovered.txt"
if grep '^empty exclusion' "$cov/uncovered.txt"; then
  echo "coverage: an excluded range holds no line or branch point"
  status=1
fi

miss_listed=0
grep -qE '^coverage +figure( |$)' "$known" 2>/dev/null && miss_listed=1
if awk -v l="$line_pct" -v b="$branch_pct" -v t="$target" 'BEGIN { exit !(l < t || b < t) }'; then
  if [ $miss_listed -eq 1 ]; then
    echo "coverage: below target, listed in $known"
  else
    echo "coverage: below target"
    status=1
  fi
fi

# COVER POINTS
# A user point is named by its hierarchy. Verilator keeps one point per label
# in a generate loop, so those counts are summed over the loop.
points=$(grep -a "t.user" "$cov/merged.dat" | grep -a "u_hb_cover_points" |
  awk -F"'" '{
    n = split($2, field, "\001")
    for (i = 1; i <= n; i++) if (substr(field[i], 1, 2) == "h\002") hier = substr(field[i], 3)
    sub(/.*u_hb_cover_points\./, "", hier)
    gsub(/__BRA__\*__KET____DOT__/, "[*].", hier)
    split($3, tail, " ")
    count[hier] += tail[1]
  }
  END { for (h in count) print h, count[h] }')
if [ -z "$points" ]; then
  echo "coverage: no cover points in the merged data"
  exit 1
fi
while read -r name count; do
  echo "cover point $name: $count"
  if [ "$count" -eq 0 ]; then
    if awk -v n="$name" '$1 == "coverage" && $2 == n { found = 1 } END { exit !found }' "$known"; then
      echo "cover point $name not hit, listed in $known"
    else
      status=1
    fi
  fi
done <<< "$(sort <<< "$points")"

exit $status
