#!/usr/bin/env bash
# usage: dv/mutants/run.sh [id ...]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
work=$root/build/mutants
jobs=${MUTANT_JOBS:-4}
make_jobs=${MUTANT_MAKE_JOBS:-2}
timeout_floor=${MUTANT_TIMEOUT_MIN:-300}
timeout_factor=${MUTANT_TIMEOUT_FACTOR:-5}
waiver_limit=2

# rows of the table, without comments and the header
rows() {
  grep -v '^#' "$table" | awk -F'\t' 'NF && $1 != "id"'
}

row_of() {
  rows | awk -F'\t' -v id="$1" '$1 == id'
}

list_key() {
  printf '%s' "$1" | md5sum | cut -c1-10
}

# the work tree, or the commit named by MUTANT_TREE
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  if [ -n "${MUTANT_TREE:-}" ]; then
    git -C "$root" archive "$MUTANT_TREE" | tar -x -C "$1"
  else
    rsync -a --exclude=/build --exclude=/.git "$root/" "$1/"
  fi
}

# shipped sources in an order that elaborates, for the build check
rtl_files() {
  local dir=$1
  (
    cd "$dir"
    sed 's#^#rtl/#' rtl/common.f
    echo rtl/alt_me_pkg.sv
    ls rtl/*_pkg.sv | grep -vx rtl/alt_me_pkg.sv
    ls rtl/*.sv | grep -v '_pkg\.sv$'
  )
}

build_check() {
  local dir=$1
  (cd "$dir" && slang -q $(rtl_files "$dir")) > "$dir/build-check.log" 2>&1
}

# make the tests of one list in a copy, with the simulator's own time limit off so that only
# the wall-clock limit here can stop it
run_tests() {
  local dir=$1 limit=$2 tests=$3 overrides=() targets=()
  for test in $tests; do
    overrides+=("${test}_TIMEOUT=0")
    targets+=("test-$test")
  done
  env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS \
    timeout -k 30 "$limit" make -C "$dir" --no-print-directory -j "$make_jobs" \
    TEST_TIMEOUT=0 "${overrides[@]}" "${targets[@]}" > "$dir/mutant.log" 2>&1
}

# verdicts of a list from the copy's results, one "test verdict" a line
verdicts() {
  local dir=$1 tests=$2
  for test in $tests; do
    verdict=$(awk -v name="$test" '$2 == name { print $1 }' "$dir/build/results.txt" 2>/dev/null |
      tail -n 1)
    echo "$test ${verdict:-NONE}"
  done
}

# baseline of one test list on the unmodified tree: seconds, then PASS or the failing tests
baseline() {
  local tests=$1 key dir start status
  key=$(list_key "$tests")
  dir=$work/baseline/$key
  copy_tree "$dir"
  if ! build_check "$dir"; then
    echo "unmodified tree fails the build check" > "$dir/build-check.failed"
  fi
  start=$(date +%s)
  status=0
  run_tests "$dir" "${MUTANT_BASELINE_TIMEOUT:-3600}" "$tests" || status=$?
  failed=$(verdicts "$dir" "$tests" | awk '$2 != "PASS" { print $1 }' | tr '\n' ' ')
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then failed="timeout $failed"; fi
  printf '%s\t%s\n' "$(($(date +%s) - start))" "${failed:-PASS}" > "$dir/baseline.tsv"
}

# one row: copy, apply, check, run, and write build/mutants/ID.result
mutant() {
  local id=$1 file line unit class operator old new tests dir key seconds limit start status
  IFS=$'\t' read -r id file line unit class operator old new tests < <(row_of "$id")
  dir=$work/$id
  key=$(list_key "$tests")
  IFS=$'\t' read -r seconds _ < "$work/baseline/$key/baseline.tsv"
  limit=$((seconds * timeout_factor))
  [ "$limit" -ge "$timeout_floor" ] || limit=$timeout_floor
  start=$(date +%s)

  record() {
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$unit" "$class" \
      "$operator" "$1" "${2:--}" "$(($(date +%s) - start))" > "$work/$id.result"
    echo "$id $1"
  }

  if ! grep -qx PASS <(cut -f2 "$work/baseline/$key/baseline.tsv"); then
    record baseline-fail "$(cut -f2 "$work/baseline/$key/baseline.tsv")"
    return
  fi

  copy_tree "$dir"

  # the line must still read exactly as the table has it
  if ! OLD="$old" NEW="$new" LINE="$line" awk '
    function trim(text) { sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text); return text }
    NR == ENVIRON["LINE"] {
      if (trim($0) != ENVIRON["OLD"]) { found = -1; print; next }
      match($0, /^[ \t]*/)
      print substr($0, 1, RLENGTH) ENVIRON["NEW"]
      found = 1
      next
    }
    { print }
    END { exit found == 1 ? 0 : 1 }' "$dir/$file" > "$dir/$file.mutant"; then
    record line-gone "line $line no longer reads as the table has it"
    rm -rf "$dir"
    return
  fi
  mv "$dir/$file.mutant" "$dir/$file"

  # a mutant that does not elaborate is no kill
  if [ ! -e "$work/baseline/$key/build-check.failed" ] && ! build_check "$dir"; then
    record no-kill-build-error "$(grep -m1 -i error "$dir/build-check.log" | cut -c1-200)"
    return
  fi

  status=0
  run_tests "$dir" "$limit" "$tests" || status=$?
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    record no-kill-timeout "stopped after ${limit} s"
  elif grep -q 'did not build' "$dir/mutant.log"; then
    record no-kill-build-error "$(grep -m1 'did not build' "$dir/mutant.log")"
  else
    local outcome failed missing
    outcome=$(verdicts "$dir" "$tests")
    failed=$(awk '$2 == "FAIL" || $2 == "XFAIL" { print $1 }' <<< "$outcome" | tr '\n' ' ')
    missing=$(awk '$2 == "NONE" { print $1 }' <<< "$outcome" | tr '\n' ' ')
    if [ -n "$failed" ]; then
      record killed "${failed% }"
    elif [ -n "$missing" ]; then
      record no-result "no verdict from ${missing% }"
    else
      record survived
    fi
  fi
}

# internal entry points for the parallel runs
case "${1:-}" in
  --baseline)
    baseline "$2"
    exit 0
    ;;
  --row)
    mutant "$2"
    exit 0
    ;;
esac

test -f "$table" || { echo "mutants: $table not found" >&2; exit 1; }
command -v slang > /dev/null || { echo "mutants: slang not found" >&2; exit 1; }
command -v rsync > /dev/null || { echo "mutants: rsync not found" >&2; exit 1; }

# the rows to run
if [ $# -gt 0 ]; then
  ids=("$@")
  for id in "${ids[@]}"; do
    [ -n "$(row_of "$id")" ] || { echo "mutants: no row $id" >&2; exit 1; }
  done
else
  mapfile -t ids < <(rows | cut -f1)
fi
[ ${#ids[@]} -gt 0 ] || { echo "mutants: the table has no rows" >&2; exit 1; }

if [ -n "${MUTANT_TREE:-}" ]; then
  commit=$(git -C "$root" rev-parse --verify "$MUTANT_TREE^{commit}") ||
    { echo "mutants: no commit $MUTANT_TREE" >&2; exit 1; }
  echo "copies of commit $commit"
else
  echo "copies of the work tree"
fi

mkdir -p "$work"
for id in "${ids[@]}"; do rm -f "$work/$id.result"; done

# baseline of every distinct test list
mapfile -t lists < <(for id in "${ids[@]}"; do row_of "$id" | cut -f9; done | sort -u)
echo "baseline of ${#lists[@]} test lists"
printf '%s\n' "${lists[@]}" | xargs -d '\n' -P "$jobs" -I{} "$0" --baseline {}
for tests in "${lists[@]}"; do
  IFS=$'\t' read -r seconds outcome < "$work/baseline/$(list_key "$tests")/baseline.tsv"
  if [ "$outcome" != PASS ]; then
    echo "baseline failed ($outcome) for: $tests" >&2
  fi
done

echo "running ${#ids[@]} mutants, $jobs at a time"
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} "$0" --row {}

# results, in table order
results=$work/results.tsv
printf 'id\tfile\tline\tunit\tclass\toperator\tresult\tdetail\tseconds\n' > "$results"
for id in "${ids[@]}"; do
  if [ -f "$work/$id.result" ]; then
    cat "$work/$id.result" >> "$results"
  else
    printf '%s\t-\t-\t-\t-\t-\tno-result\trun did not finish\t0\n' "$id" >> "$results"
  fi
done

count() {
  awk -F'\t' -v result="$1" 'NR > 1 && $7 == result' "$results" | wc -l
}
killed=$(count killed)
survived=$(count survived)
not_built=$(count no-kill-build-error)
timed_out=$(count no-kill-timeout)
gone=$(count line-gone)
baseline_failed=$(count baseline-fail)
undecided=$(count no-result)

awk -F'\t' 'NR > 1 { printf "%-5s %-9s %-8s %-20s %s:%s\n", $1, $4, $5, $7, $2, $3 }' "$results"
echo "$killed killed, $survived survived, $not_built not built"
if [ $((timed_out + gone + baseline_failed + undecided)) -gt 0 ]; then
  echo "$timed_out timed out, $gone lines gone, $baseline_failed on a failing baseline," \
    "$undecided without a verdict"
fi

# survivors need a waiver, and at most two rows may have one
status=0
waived=()
if [ -f "$waivers" ]; then
  mapfile -t waived < <(grep -v '^#' "$waivers" | awk -F'\t' 'NF >= 2 && $2 != "" { print $1 }')
fi
if [ ${#waived[@]} -gt $waiver_limit ]; then
  echo "mutants: ${#waived[@]} waivers, at most $waiver_limit are allowed" >&2
  status=1
fi
while IFS=$'\t' read -r id _ _ _ _ _ result _; do
  case $result in
    killed) ;;
    survived)
      if printf '%s\n' "${waived[@]}" | grep -qx "$id"; then
        echo "$id survived, waived"
      else
        echo "mutants: $id survived" >&2
        status=1
      fi
      ;;
    no-kill-build-error | line-gone)
      echo "mutants: $id is $result, so the row must leave the table" >&2
      status=1
      ;;
    *)
      echo "mutants: $id is $result" >&2
      status=1
      ;;
  esac
done < <(tail -n +2 "$results")
exit $status
