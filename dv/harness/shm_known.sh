#!/usr/bin/env bash
# =============================================================================
# shm_known.sh
# Judges one run against the known-failure list
# =============================================================================
#
# usage: shm_known.sh LIST SEED NAME ALIAS [LOG EXIT_STATUS]
#
# Without a log it prints the first entry that excuses the whole run, and
# exits with 1 when there is none. With the log of a harness run it prints
# PASS, KNOWN or FAIL with the reason, and exits with 1 on FAIL.

set -u

list=$1
seed=$2
name=$3
alias=$4
log=${5:-}
status=${6:-}

if [ ! -f "$list" ]; then
  echo "shm_known.sh: no known-failure list $list" >&2
  [ -n "$log" ] && echo "FAIL (no known-failure list $list)"
  exit 1
fi
if [ -n "$log" ] && [ ! -f "$log" ]; then
  echo "FAIL (no log $log)"
  exit 1
fi

awk -v seed="$seed" -v name="$name" -v alias="$alias" -v harness="${log:+1}" -v status="$status" '
  function seed_listed(seeds,    items, count, i, bounds) {
    count = split(seeds, items, ",")
    for (i = 1; i <= count; i++) {
      if (split(items[i], bounds, "-") == 2) {
        if (seed + 0 >= bounds[1] + 0 && seed + 0 <= bounds[2] + 0) return 1
      } else if (items[i] + 0 == seed + 0) return 1
    }
    return 0
  }

  function figure_listed(figure,    i) {
    for (i = 1; i <= figures; i++)
      if (index(figure, figure_prefix[i]) == 1) return 1
    return 0
  }

  # entries for this run
  FILENAME == ARGV[1] {
    if ($0 ~ /^#/ || NF == 0) next
    entry = $1; seeds = ""
    if ((at = index(entry, "@"))) { seeds = substr(entry, at + 1); entry = substr(entry, 1, at - 1) }
    if (entry != name && entry != alias) next
    if (seeds != "" && !seed_listed(seeds)) next
    rest = substr($0, index($0, $1) + length($1))
    sub(/^[ \t]+/, "", rest)
    if (rest ~ /^"[^"]+"/) {
      if (seeds != "") figure_prefix[++figures] = substr(rest, 2, index(substr(rest, 2), "\"") - 1)
    } else if (whole == "") whole = $0
    next
  }

  # failures of the log
  /^ +FAIL / {
    checks++
    line = $0
    sub(/^ +FAIL /, "", line)
    figure = line
    if (sub(/^figure misses its target: /, "", figure)) {
      sub(/ \(cycle [0-9]+\)$/, "", figure)
      if (figure_listed(figure)) { excused++; next }
    }
    if (unexcused == "") unexcused = line
    next
  }
  $0 == "PASS " name { passed = 1 }
  $0 == "FAIL " name { ended = 1 }
  { last = $0 }

  END {
    if (!harness) {
      if (whole == "") exit 1
      print whole
      exit 0
    }

    # Bench::fail prints the first twelve failures only, and after that only
    # figure misses show, so a longer list cannot prove that nothing else failed.
    if (status == 0 && passed) verdict = "PASS"
    else if (status != 1) verdict = "FAIL (exit status " status ")"
    else if (!ended || last !~ /^[0-9]+ passed, [0-9]+ failed$/) verdict = "FAIL (log ends before the result)"
    else if (!checks) verdict = "FAIL (no failure in the log)"
    else if (checks >= 12) verdict = "FAIL (" checks " failures, past the twelve that the bench reports)"
    else if (unexcused != "") verdict = "FAIL (not excused: " unexcused ")"
    else verdict = "KNOWN (" excused " listed figure " (excused == 1 ? "miss" : "misses") ")"
    print verdict
    exit (verdict ~ /^FAIL/)
  }
' "$list" ${log:+"$log"}
