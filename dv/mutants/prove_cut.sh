#!/usr/bin/env bash
# Prove the SPAD row whose full miter is too large, on a cut miter
#
# Usage: dv/mutants/prove_cut.sh
# The fault is applied to a fresh copy of its module, and the RAMs (m53) are
# cut out of both copies. The miter feeds both copies one free read-data input
# and asserts that both drive the same RAM ports in every cycle, so the proof
# holds for any RAM of any depth. ABC dprove decides it in
# build/mutants/equiv/cut. Only "Networks are equivalent" passes.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cut=$root/dv/mutants/equiv/cut
out=$root/build/mutants/equiv/cut
mkdir -p "$out/m53"
rtl=$root/rtl
mapfile -t sources < <(sed -e '/^\s*$/d' -e "s|^|$rtl/|" "$rtl/blr_spad.f")
status=0

# Apply the fault of a row to a copy of its module
mutate() {
  local id=$1 out=$2 row file line old new
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
  IFS=$'\t' read -r _ _ file line old new _ <<<"$row"
  OLD=$old NEW=$new LINE=$line MODULE=$(basename "$file" .sv) perl -e '
    my @lines = <STDIN>;
    my ($best, $gap);
    for my $i (0 .. $#lines) {
      (my $text = $lines[$i]) =~ s/^\s+|\s+$//g;
      next unless $text eq $ENV{OLD};
      my $d = abs($i + 1 - $ENV{LINE});
      ($best, $gap) = ($i, $d) if $d <= 100 && (!defined($gap) || $d < $gap);
    }
    defined $best or die "run: old text not found\n";
    $lines[$best] =~ s/^(\s*).*?(\s*)$/$1$ENV{NEW}$2/s;
    s/^module\s+$ENV{MODULE}\b/module $ENV{MODULE}_mutant/ for @lines;
    print @lines;
  ' <"$root/$file" >"$out"
}

# Build a miter AIG and prove it
prove() {
  local dir=$1 top=$2
  shift 2
  cat >"$dir/miter.ys" <<YS
read_slang -D SYNTHESIS --top $top ${sources[*]} $*
prep -top $top
flatten
memory_map
opt -full
techmap
async2sync
dffunmap
setundef -zero -init
aigmap
opt_clean
write_aiger -zinit $dir/miter.aig
YS
  echo "run: building $top"
  yosys -q -l "$dir/yosys.log" "$dir/miter.ys" >/dev/null 2>&1 || { echo "run: $top did not build"; status=1; return; }
  echo "run: proving $top"
  (cd "$dir" && TMPDIR=/tmp timeout 600 yosys-abc -c "read_aiger miter.aig; fold; orpos; strash; dprove -v" >dprove.log 2>&1) || true
  if grep -q 'Networks are equivalent' "$dir/dprove.log"; then
    echo "run: $top proven ($(grep 'Networks are equivalent' "$dir/dprove.log"))"
  else
    echo "run: $top not proven"
    status=1
  fi
}

# m53, bank RAMs cut out and shared
mutate m53 "$out/m53/mutant.sv"
perl "$cut/banks_cut.pl" blr_spad_banks blr_spad_banks_cut <"$rtl/blr_spad_banks.sv" >"$out/m53/gold_cut.sv"
perl "$cut/banks_cut.pl" blr_spad_banks_mutant blr_spad_banks_mutant_cut <"$out/m53/mutant.sv" >"$out/m53/mutant_cut.sv"
prove "$out/m53" blr_spad_banks_cut_miter "$out/m53/gold_cut.sv" "$out/m53/mutant_cut.sv" \
  "$cut/blr_spad_banks_cut_miter.sv"

exit $status
