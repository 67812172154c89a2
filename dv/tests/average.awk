# usage: awk -v limit=CYCLES -v name=TEST [-v report=1] -f average.awk LOG...
# report=1 prints the average without holding it to the limit, for one clip of several
$1 == "average" && $4 == "cycles" {
  clip[FILENAME] = substr($2, 1, length($2) - 1)
  cycles[FILENAME] = $3
  ctus[FILENAME] = $6
}

$1 == "PASS" {
  passed[FILENAME] = 1
}

END {
  status = 0
  for (i = 1; i <= ARGC - 1; ++i) {
    file = ARGV[i]
    if (!(file in cycles)) {
      printf "error: %s has no average line\n", file
      status = 1
      continue
    }
    if (!(file in passed)) {
      printf "error: %s did not pass\n", file
      status = 1
    }
    printf "clip %s %d cycles over %d ctus, %.0f per ctu\n", clip[file], cycles[file], ctus[file],
      cycles[file] / ctus[file]
    total_cycles += cycles[file]
    total_ctus += ctus[file]
  }
  if (total_ctus == 0) {
    print "error: no CTU measured"
    exit 1
  }
  measured = total_cycles / total_ctus
  printf "target average: measured %.0f, limit %d\n", measured, limit
  if (measured > limit && !report) {
    print "error: average above its limit"
    status = 1
  }
  print (status ? "FAIL" : "PASS") " " name
  exit status
}
