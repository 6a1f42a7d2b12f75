#!/usr/bin/env bash
# Prove a surviving mutant equivalent
#
# Usage: dv/mutants/prove.sh ID
#
# The row's module and a copy of it with the fault applied are compared by the
# miter dv/mutants/equiv/MODULE_miter.sv, which drives both with the same
# inputs and asserts equal outputs. A module without a miter of its own is
# compared inside the one module that instantiates it and has a miter. Both
# copies start in the same state, every register at zero, and the miter holds
# reset in the first cycle. ABC's dprove (register correspondence, then
# induction) decides it in build/mutants/equiv/ID, and PDR gets a longer run
# when dprove leaves it undecided. A miter without registers is decided by
# dprove's combinational check. Only a finished proof passes.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
id=${1:?usage: prove.sh ID}

# Read the row
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n $row ]] || { echo "prove: no row $id" >&2; exit 2; }
for tool in yosys yosys-abc; do
  command -v "$tool" >/dev/null || { echo "prove: $tool is missing" >&2; exit 1; }
done
IFS=$'\t' read -r _ unit file line old new _ <<<"$row"
module=$(basename "$file" .sv)
top=$module
miter=$root/dv/mutants/equiv/${module}_miter.sv

# Prove a module without a miter of its own through the miter of the one
# module that instantiates it
if [[ ! -f $miter ]]; then
  mapfile -t parents < <(
    grep -lE "^\s*${module}(\s|\(|#|$)" "$root"/rtl/*.sv | while read -r path; do
      parent=$(basename "$path" .sv)
      [[ $parent != "$module" && -f $root/dv/mutants/equiv/${parent}_miter.sv ]] && echo "$parent"
    done)
  [[ ${#parents[@]} -eq 1 ]] || { echo "prove: no miter for $module" >&2; exit 1; }
  top=${parents[0]}
  miter=$root/dv/mutants/equiv/${top}_miter.sv
fi

# Copy the sources and write the mutant as a module of its own
dir=$root/build/mutants/equiv/$id
rm -rf "$dir"
mkdir -p "$dir"
cp -r "$root/rtl" "$dir/rtl"
OLD=$old NEW=$new LINE=$line MODULE=$module perl -e '
  my @lines = <STDIN>;
  my ($best, $gap);
  for my $i (0 .. $#lines) {
    (my $text = $lines[$i]) =~ s/^\s+|\s+$//g;
    next unless $text eq $ENV{OLD};
    my $d = abs($i + 1 - $ENV{LINE});
    ($best, $gap) = ($i, $d) if $d <= 100 && (!defined($gap) || $d < $gap);
  }
  defined $best or die "prove: old text not found\n";
  $lines[$best] =~ s/^(\s*).*?(\s*)$/$1$ENV{NEW}$2/s;
  s/^module\s+$ENV{MODULE}\b/module $ENV{MODULE}_mutant/ for @lines;
  print @lines;
  print STDERR "prove: fault applied at line ", $best + 1, "\n";
' <"$dir/$file" >"$dir/mutant.sv"

# Add a copy of the instantiating module that holds the mutant
if [[ $top != "$module" ]]; then
  TOP=$top MODULE=$module perl -pe '
    s/^module\s+$ENV{TOP}\b/module $ENV{TOP}_mutant/;
    s/^(\s*)$ENV{MODULE}(?=\s|\(|#|$)/$1$ENV{MODULE}_mutant/;
  ' <"$dir/rtl/$top.sv" >>"$dir/mutant.sv"
fi

# Write the miter as an AIG, every register starting at zero
# The SPAD and chirp rows belong to their own blocks and file lists
list=blr.f
[[ $unit == spad_* ]] && list=blr_spad.f
[[ $unit == chirp_* ]] && list=blr_chirp.f
mapfile -t sources < <(sed -e '/^\s*$/d' -e "s|^|$dir/rtl/|" "$dir/rtl/$list")
steps="prep -top ${top}_miter
flatten
memory_map
opt -full
techmap
async2sync
dffunmap
setundef -zero -init
aigmap
opt_clean
write_aiger -zinit $dir/miter.aig"
printf 'read_slang -D SYNTHESIS --top %s_miter %s %s %s\n%s\n' \
  "$top" "${sources[*]}" "$dir/mutant.sv" "$miter" "$steps" >"$dir/miter.ys"

# The front end cannot read every concurrent assertion of the design (those of
# the AXI4-Lite port). Such a design is read again without its assertions, and
# the miter on its own after it, with both copies at their default parameters.
packages=$(printf '%s\n' "${sources[@]}" | grep '_pkg\.sv$' | tr '\n' ' ')
printf 'read_slang -D SYNTHESIS --ignore-assertions --top %s --top %s_mutant %s %s\nread_slang -D SYNTHESIS --top %s_miter %s %s\n%s\n' \
  "$top" "$top" "${sources[*]}" "$dir/mutant.sv" "$top" "$packages" "$miter" "$steps" >"$dir/miter_split.ys"

# Prove it by register correspondence and induction
if [[ $top == "$module" ]]; then
  echo "prove: $id, $module against its mutant"
else
  echo "prove: $id, $top against its copy with the mutant of $module"
fi
cd "$dir"
if ! yosys -q -l yosys.log miter.ys >/dev/null 2>&1; then
  if ! grep -q 'SVA unsupported' yosys.log; then
    tail -n 5 yosys.log
    echo "prove: $id, the miter did not build"
    exit 1
  fi
  echo "prove: $id, design read again without its assertions"
  if ! yosys -q -l yosys_split.log miter_split.ys >/dev/null 2>&1; then
    tail -n 5 yosys_split.log
    echo "prove: $id, the miter did not build"
    exit 1
  fi
fi
TMPDIR=/tmp yosys-abc -c "read_aiger miter.aig; fold; orpos; strash; dprove -v" >abc.log 2>&1 || true
# A miter without registers goes to combinational equivalence, which reports an
# unsatisfiable miter output instead
if grep -q 'Networks are equivalent' abc.log; then
  echo "prove: $id is equivalent (build/mutants/equiv/$id/abc.log)"
elif grep -q 'The network has no latches' abc.log && grep -q '^UNSATISFIABLE' abc.log; then
  echo "prove: $id is equivalent, combinational miter unsatisfiable (build/mutants/equiv/$id/abc.log)"
elif ! grep -qE 'Networks are not equivalent|^SATISFIABLE' abc.log; then
  # Retry an undecided miter with PDR alone, which gets only a short slice inside dprove
  echo "prove: $id undecided by dprove, running pdr"
  TMPDIR=/tmp yosys-abc -c "read_aiger miter.aig; fold; orpos; strash; scorr; pdr -v -T 900" >pdr.log 2>&1 || true
  if grep -q '^Property proved' pdr.log; then
    echo "prove: $id is equivalent (build/mutants/equiv/$id/pdr.log)"
  else
    grep -vE '^\s*$' pdr.log | tail -n 5
    echo "prove: $id not proven"
    exit 1
  fi
else
  grep -vE '^\s*$' abc.log | tail -n 5
  echo "prove: $id not proven"
  exit 1
fi
