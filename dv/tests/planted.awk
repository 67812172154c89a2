# usage: awk -v limit=PERCENT -v name=TEST -f planted.awk LOG...
$1 == "planted" && $4 == "of" {
  clip[FILENAME] = substr($2, 1, length($2) - 1)
  hits[FILENAME] = $3
  counted[FILENAME] = $5
  left_out[FILENAME] = $9
}

$1 == "PASS" {
  passed[FILENAME] = 1
}

END {
  status = 0
  for (i = 1; i <= ARGC - 1; ++i) {
    file = ARGV[i]
    if (!(file in counted)) {
      printf "error: %s has no planted line\n", file
      status = 1
      continue
    }
    if (!(file in passed)) {
      printf "error: %s did not pass\n", file
      status = 1
    }
    printf "clip %s: %d of %d 16x16 PUs exact, %.1f%%, %d left out\n", clip[file], hits[file],
      counted[file], counted[file] ? 100 * hits[file] / counted[file] : 0, left_out[file]
    total_hits += hits[file]
    total_counted += counted[file]
    total_left += left_out[file]
  }
  if (total_counted == 0) {
    print "error: no 16x16 PU counted"
    exit 1
  }
  measured = 100 * total_hits / total_counted
  printf "all clips: %d of %d 16x16 PUs exact, %d left out\n", total_hits, total_counted, total_left
  printf "target planted: measured %.1f%%, limit %.1f%%\n", measured, limit
  if (measured < limit) {
    print "error: planted motion below its limit"
    status = 1
  }
  print (status ? "FAIL" : "PASS") " " name
  exit status
}
