#!/usr/bin/env bash
# Run the mutant table
#
# Usage: dv/mutants/run.sh [-j JOBS] [-t SECONDS] [-T TEST] [--record] [ID...]
#
# Every row is applied to its own copy of rtl/ and dv/ under build/mutants/ID
# and its test runs there through the top Makefile. The tests named in the
# table also run once on an unchanged copy, so that a kill is known to come
# from the fault. The run fails when a baseline test fails or a row that is
# not waived survives, times out, is not applied or does not build. -T runs
# the rows on another test, and --record writes the outcomes into the table.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=$root/build/mutants
jobs=$(nproc)
force_test=
assert_pattern='^ERROR: .*\.sv:[0-9]+:|ProcAssertFail|[Aa]ssertion.*[Ff]ail'
failed_pattern='cocotb\.regression +[A-Za-z0-9_.]+ failed'
limit=300
record=0
ids=()

while [[ $# -gt 0 ]]; do
  case $1 in
    -j) jobs=$2; shift 2 ;;
    -t) limit=$2; shift 2 ;;
    -T) force_test=$2; shift 2 ;;
    --record) record=1; shift ;;
    -h | --help) sed -n '3,10p' "$0" | sed 's/^# \{0,1\}//'; exit 0 ;;
    -*) echo "run: unknown option $1" >&2; exit 2 ;;
    *) ids+=("$1"); shift ;;
  esac
done

# Print the field of a row by column name
field() {
  awk -F'\t' -v id="$1" -v col="$2" '
    $1 == "id" { for (i = 1; i <= NF; i++) name[$i] = i; next }
    $1 == id { print $(name[col]); exit }
  ' "$table"
}

# Pick the test a row runs: the test given by -T, the test that killed it
# last, else its own
row_test() {
  local outcome
  if [[ -n $force_test ]]; then
    echo "$force_test"
    return
  fi
  outcome=$(field "$1" outcome)
  if [[ $outcome =~ ^killed\ by\ ([a-z0-9_-]+) ]]; then
    echo "${BASH_REMATCH[1]}"
  else
    field "$1" test
  fi
}

# Copy the sources into a run folder
make_copy() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  cp -r "$root/dv" "$dir/dv"
  rm -rf "$dir/dv/mutants"
  find "$dir/dv" -name __pycache__ -prune -exec rm -rf {} +
}

# Apply one row to a copy: the old text nearest its recorded line
apply_row() {
  local dir=$1 id=$2
  local file line old new
  file=$(field "$id" file)
  line=$(field "$id" line)
  old=$(field "$id" old)
  new=$(field "$id" new)
  [[ -f $dir/$file ]] || { echo "file $file is gone"; return 1; }
  OLD=$old NEW=$new LINE=$line FILE=$dir/$file perl -e '
    open(my $in, "<", $ENV{FILE}) or die "cannot read $ENV{FILE}\n";
    my @lines = <$in>;
    close($in);
    my ($best, $gap);
    for my $i (0 .. $#lines) {
      (my $text = $lines[$i]) =~ s/^\s+|\s+$//g;
      next unless $text eq $ENV{OLD};
      my $d = abs($i + 1 - $ENV{LINE});
      next if $d > 100;
      ($best, $gap) = ($i, $d) if !defined($gap) || $d < $gap;
    }
    defined $best or die "old text not found\n";
    $lines[$best] =~ s/^(\s*).*?(\s*)$/$1$ENV{NEW}$2/s;
    open(my $outf, ">", $ENV{FILE}) or die "cannot write $ENV{FILE}\n";
    print $outf @lines;
    close($outf);
    print "applied at line ", $best + 1, "\n";
  '
}

# Judge one finished run: pass, fail, not built, timeout or broken
judge() {
  local run=$1 rc=$2
  if [[ $rc -eq 124 || $rc -eq 137 ]]; then
    echo timeout
    return
  fi
  if [[ ! -f $run/status ]]; then
    echo "broken (no status)"
    return
  fi
  local status started failures cases asserts
  status=$(cat "$run/status")
  started=$(grep -c 'cocotb.regression.*running' "$run/sim.log" 2>/dev/null || true)
  if [[ ! -f $run/results.xml ]]; then
    if [[ $started -eq 0 ]]; then
      echo "not built"
    elif [[ $status -ne 0 ]]; then
      echo fail
    else
      echo "broken (no results)"
    fi
    return
  fi
  cases=$(grep -o '<testcase' "$run/results.xml" | wc -l)
  failures=$(grep -oE '<(failure|error)' "$run/results.xml" | wc -l)
  asserts=$(grep -cE "$assert_pattern" "$run/sim.log" || true)
  if [[ $status -ne 0 || $failures -gt 0 || $asserts -gt 0 ]]; then
    echo fail
  elif [[ $cases -eq 0 ]]; then
    echo "broken (no test ran)"
  else
    echo pass
  fi
}

# Run one test in a run folder through the top Makefile. A failed design
# assertion or a failed test case already decides the run, so the simulator is
# stopped at the first one instead of running the test to its end. A baseline
# run stops only at a failed design assertion, so its verdict covers every case.
run_test() {
  local dir=$1 test=$2 stop=$3
  local tb=$dir/dv/tb/blr_tb.f
  [[ -f $tb ]] || tb=$dir/dv/tb/tb.f
  local -a args=(ROOT="$dir" BUILD="$dir/build" TOP_TB_F="$tb")
  [[ -n ${PYTHON:-} ]] && args+=(PYTHON="$PYTHON")
  local run=$dir/build/runs/$test
  rm -rf "$run"
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL timeout -k 20 "$limit" \
    make -C "$root" --no-print-directory "${args[@]}" "$run/status" >"$dir/make.log" 2>&1 &
  local pid=$! rc=0
  while kill -0 "$pid" 2>/dev/null; do
    if grep -m 1 -E "$stop" "$run/sim.log" >"$dir/assertion.log" 2>/dev/null; then
      kill -TERM "$pid" 2>/dev/null || true
      wait "$pid" || true
      echo fail
      return
    fi
    sleep 2
  done
  wait "$pid" || rc=$?
  judge "$run" "$rc"
}

# Elaborate the copy of the block that a row changes
build_check() {
  local dir=$1 id=$2
  local unit
  unit=$(field "$id" unit)
  if [[ $unit == spad_* ]]; then
    (cd "$root" && slang -q --top blr_spad_top -F "$dir/rtl/blr_spad.f")
  elif [[ $unit == chirp_* ]]; then
    (cd "$root" && slang -q --top blr_chirp_top -F "$dir/rtl/blr_chirp.f")
  else
    (cd "$root" && slang -q --top blr_top -F "$dir/rtl/blr.f")
  fi
}

# Do one job: base:TEST or a row id
one() {
  local job=$1 start verdict
  start=$(date +%s)
  if [[ $job == base:* ]]; then
    local test=${job#base:}
    local dir=$out/base/$test
    make_copy "$dir"
    echo "run: baseline $test started"
    verdict=$(run_test "$dir" "$test" "$assert_pattern")
    echo "$verdict" >"$dir/verdict"
    echo $(($(date +%s) - start)) >"$dir/seconds"
    echo "run: baseline $test $verdict after $(($(date +%s) - start)) s"
    return 0
  fi
  local dir=$out/$job test
  test=$(row_test "$job")
  make_copy "$dir"
  if ! apply_row "$dir" "$job" >"$dir/apply.log" 2>&1; then
    verdict="not applied"
  elif ! build_check "$dir" "$job" >"$dir/build_check.log" 2>&1; then
    verdict="not built"
  else
    echo "run: $job on $test started ($(cat "$dir/apply.log"))"
    verdict=$(run_test "$dir" "$test" "$assert_pattern|$failed_pattern")
  fi
  echo "$test	$verdict	$(($(date +%s) - start))" >"$dir/verdict"
  echo "run: $job $verdict by $test after $(($(date +%s) - start)) s"
}

[[ -f $table ]] || { echo "run: no table $table" >&2; exit 1; }
command -v slang >/dev/null || { echo "run: slang is missing" >&2; exit 1; }
mkdir -p "$out"

# Select rows and their tests
mapfile -t all_ids < <(awk -F'\t' '/^m[0-9]/ {print $1}' "$table")
if [[ ${#ids[@]} -eq 0 ]]; then
  ids=("${all_ids[@]}")
fi
declare -A row_kind
run_ids=()
for id in "${ids[@]}"; do
  outcome=$(field "$id" outcome)
  [[ -n $(field "$id" file) ]] || { echo "run: no row $id" >&2; exit 2; }
  if [[ $outcome =~ ^(equivalent|waived) ]]; then
    row_kind[$id]=skip
  else
    run_ids+=("$id")
  fi
done
mapfile -t tests < <(for id in "${run_ids[@]}"; do row_test "$id"; done | sort -u)

# Start the longest tests first, by the last baseline times
job_list() {
  local test id seconds
  for test in "${tests[@]}"; do
    seconds=$(cat "$out/times/$test" 2>/dev/null || echo 60)
    echo "$seconds base:$test"
  done
  for id in "${run_ids[@]}"; do
    test=$(row_test "$id")
    seconds=$(cat "$out/times/$test" 2>/dev/null || echo 60)
    echo "$seconds $id"
  done
}

echo "run: ${#run_ids[@]} mutants and ${#tests[@]} baseline tests on $jobs jobs, limit $limit s each"
start=$(date +%s)
export -f one make_copy apply_row build_check judge run_test field row_test
export root table out limit force_test assert_pattern failed_pattern
job_list | sort -k1,1nr -s | awk '{print $2}' |
  xargs -P "$jobs" -I{} bash -c 'one "$1"' _ {} || true
elapsed=$(($(date +%s) - start))

# Keep the baseline times for the order of the next run
mkdir -p "$out/times"
for test in "${tests[@]}"; do
  if [[ -f $out/base/$test/seconds ]]; then
    cp "$out/base/$test/seconds" "$out/times/$test"
  fi
done

# Report every row
bad=0
printf '\n%-4s %-9s %-8s %-22s %s\n' id unit class test result
for test in "${tests[@]}"; do
  verdict=$(cat "$out/base/$test/verdict" 2>/dev/null || echo "no verdict")
  if [[ $verdict != pass ]]; then
    printf '%-4s %-9s %-8s %-22s %s\n' base - - "$test" "baseline $verdict"
    bad=1
  fi
done
killed=0 survived=0 waived=0 other=0
declare -A result
for id in "${ids[@]}"; do
  unit=$(field "$id" unit)
  class=$(field "$id" class)
  if [[ ${row_kind[$id]:-} == skip ]]; then
    outcome=$(field "$id" outcome)
    printf '%-4s %-9s %-8s %-22s %s\n' "$id" "$unit" "$class" - "${outcome%%:*} (see the table)"
    waived=$((waived + 1))
    continue
  fi
  IFS=$'\t' read -r test verdict _ <"$out/$id/verdict" 2>/dev/null || { test=$(row_test "$id"); verdict="no verdict"; }
  base=$(cat "$out/base/$test/verdict" 2>/dev/null || echo "no verdict")
  case $verdict in
    fail)
      if [[ $base == pass ]]; then
        result[$id]="killed by $test"
        killed=$((killed + 1))
      else
        result[$id]="unknown, baseline $base"
        other=$((other + 1))
      fi
      ;;
    pass) result[$id]=survived; survived=$((survived + 1)) ;;
    *) result[$id]=$verdict; other=$((other + 1)) ;;
  esac
  printf '%-4s %-9s %-8s %-22s %s\n' "$id" "$unit" "$class" "$test" "${result[$id]}"
done
echo
echo "run: $killed killed, $survived survived, $waived waived or equivalent, $other not judged, in $elapsed s"

# Write the outcomes into the table
if [[ $record -eq 1 ]]; then
  for id in "${!result[@]}"; do
    value=${result[$id]}
    [[ $value == "not built" || $value == "not applied" || $value == survived || $value == killed\ by* ]] || continue
    ID=$id VALUE=$value perl -i -F'\t' -lane '
      if ($F[0] eq "id") { ($col) = grep { $F[$_] eq "outcome" } 0 .. $#F }
      if ($F[0] eq $ENV{ID}) { $F[$col] = $ENV{VALUE}; $_ = join("\t", @F) }
      print
    ' "$table"
  done
  echo "run: outcomes written to $table"
fi

if [[ $bad -ne 0 || $survived -ne 0 || $other -ne 0 ]]; then
  echo "run: FAILED"
  exit 1
fi
echo "run: every mutant killed or waived"
