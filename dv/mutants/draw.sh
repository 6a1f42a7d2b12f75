#!/usr/bin/env bash
# Draw the mutant table
#
# Usage: dv/mutants/draw.sh                  first draw, 30 rows
#        dv/mutants/draw.sh --spad            first draw of the SPAD histogram processor, 30 rows
#        dv/mutants/draw.sh --chirp           first draw of the chirped ranging engine, 30 rows
#        dv/mutants/draw.sh --add UNIT CLASS  one more row for UNIT, CLASS control or data
#        dv/mutants/draw.sh --add UNIT CLASS FILE  the same, drawn from FILE only (a module the unit now shares)
#        dv/mutants/draw.sh --list UNIT       candidate lines of UNIT
#        dv/mutants/draw.sh --remove ID REASON  move a row that does not build or whose line is gone to removed.tsv
#
# The first draw is kept. Later draws only append rows and never redraw a line
# that is in the table or was removed from it.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
removed=dv/mutants/removed.tsv
header='# Deliberate test bugs: every row is a one-line RTL fault that is applied only to a copy of rtl/ under build/mutants/, never to rtl/ itself.'
columns=$'id\tunit\tfile\tline\told\tnew\toperator\tclass\ttest\toutcome'

# Unit, files, control rows, data rows, test
units=(
  "seq      blr_seq.sv                        1 1 full-adc_gaps"
  "ingest   blr_ingest.sv                     1 1 full-adc_gaps"
  "accum    blr_accum.sv                      1 1 full-adc_gaps"
  "banks    blr_banks.sv                      1 1 fmt-back_to_back"
  "ram_1r1w blr_ram_1r1w.sv                   1 1 fmt-back_to_back"
  "fmt      blr_fmt.sv,blr_fmt_stream.sv,blr_fmt_xform.sv 2 1 fmt-delta_background"
  "post     blr_post.sv,blr_post_acc.sv,blr_post_full.sv,blr_post_mul.sv,blr_post_out.sv,blr_post_round.sv,blr_post_window.sv 1 2 unit-post"
  "div      blr_div.sv                        1 1 unit-post"
  "echo     blr_echo.sv,blr_echo_div.sv       1 1 full-single_echo"
  "dma      blr_dma.sv,blr_dma_pack.sv,blr_dma_wdata.sv,blr_dma_beats.sv 2 1 full-bus_error"
  "fifo     blr_fifo.sv                       1 1 unit-post"
  "csr      blr_csr.sv,blr_run_ctrl.sv                                    1 2 full-registers"
  "check    blr_check.sv                      1 1 full-registers"
)

# Units of the SPAD histogram processor, drawn once with --spad
spad_units=(
  "spad_sched  blr_spad_sched.sv                 2 1 spad-basic"
  "spad_ingest blr_spad_ingest.sv                2 2 spad-port_rows"
  "spad_hist   blr_spad_hist.sv                  2 1 spad-basic"
  "spad_banks  blr_spad_banks.sv,blr_ram_1p.sv   1 2 spad-basic"
  "spad_rate   blr_spad_rate.sv,blr_spad_rate_scan.sv,blr_spad_rate_div.sv,blr_spad_rate_stats.sv,blr_spad_rate_beats.sv 2 3 spad-unit-rate"
  "spad_detect blr_spad_detect.sv,blr_spad_detect_div.sv,blr_spad_detect_window.sv,blr_spad_detect_sig.sv,blr_spad_detect_peak.sv,blr_spad_detect_finish.sv 2 3 spad-widths"
  "spad_dma    blr_spad_dma.sv,blr_spad_dma_pack.sv,blr_spad_dma_wdata.sv,blr_dma_ring.sv,blr_dma_stream.sv 2 1 spad-bus_error"
  "spad_csr    blr_spad_csr.sv,blr_spad_csr_check.sv 2 2 spad-check_rules"
)

# Units of the chirped ranging engine, drawn once with --chirp
chirp_units=(
  "chirp_nco   blr_chirp_nco.sv,blr_chirp_cordic.sv   2 1 chirp-unit-frontend"
  "chirp_mix   blr_chirp_mix.sv                       1 2 chirp-unit-frontend"
  "chirp_cic   blr_chirp_cic.sv                       1 2 chirp-unit-frontend"
  "chirp_fir   blr_chirp_fir.sv                       1 2 chirp-unit-frontend"
  "chirp_accum blr_chirp_accum.sv,blr_chirp_banks.sv  2 2 chirp-unit-accum-c2"
  "chirp_fft   blr_chirp_fft.sv,blr_chirp_fft_window.sv,blr_chirp_fft_stage.sv,blr_chirp_fft_delay.sv,blr_chirp_fft_twiddle.sv 2 2 chirp-unit-fft-1024x2"
  "chirp_echo  blr_chirp_echo.sv,blr_chirp_echo_power.sv,blr_chirp_echo_float.sv,blr_chirp_echo_keep.sv,blr_chirp_echo_finish.sv,blr_chirp_echo_add.sv,blr_chirp_echo_lzc.sv 2 2 chirp-unit-echo"
  "chirp_dma   blr_chirp_dma.sv,blr_chirp_dma_wdata.sv 2 1 chirp-unit-dma"
  "chirp_csr   blr_chirp_csr.sv,blr_chirp_csr_check.sv 2 1 chirp-check_rules"
)

# Endless bytes from a named seed, for shuf --random-source
seeded() {
  openssl enc -aes-256-ctr -pbkdf2 -nosalt -pass "pass:bichir-mutants-$1" </dev/zero 2>/dev/null
}

# List candidate lines as file, line, class and text
candidates() {
  local file
  for file in "$@"; do
    perl -ne '
      BEGIN { $decl = qr/^(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|input|output|inout|genvar|import|function|endfunction|task|endtask|module|endmodule|package|endpackage|for|generate|endgenerate|initial|final|\`|else\s*$|end\b|begin\b|case|endcase|default\s*:\s*;|return)/;
              $ctl = qr/(state|seg|_st\b|valid|ready|(^|_)en(_|\b)|enable|count|ptr|take|start|stop|last|first|busy|full|empty|done|(^|_)go(_|\b)|run|req|ack|pend|wait|drain|hold|halt|push|pop|load|left|step|pass|fail|error|open|boundary|fire|release|grant|idle|flush|hit|irq|overrun|drop|credit|level|beat|phase_n|remain|turn|guard|enter|change|period|div_|chip_|_cnt|counter|index|idx|sel\b|_sel|mode|credit|outstanding|burst|wrap|slot|owns|end\b|_end|in_frame|fire|^wr_|^rd_|strobe|_ok\b|^ok|match|_is_|^is_|commit|reject|accept|settle)/; }
      chomp; $n = $.;
      if (/^\s*module\b/) { $header = 1 }
      if ($header) { $header = 0 if /\)\s*;\s*$/; next }
      if (/^\s*\/\/\s*Assertions/ || /^\s*`ifndef\s+SYNTHESIS/) { $skip = 1 }
      if (/^\s*endmodule/) { $skip = 0; next }
      $macro = 1 if /begin\s*:\s*g_macro\b/;
      $macro = 0 if /begin\s*:\s*g_flops\b/;
      next if $macro;
      next if $skip;
      if ($cont_decl) { $cont_decl = 0 if /;\s*(\/\/.*)?$/; next }
      s/\s*\/\/.*$//;
      next if /^\s*$/;
      if (/^\s*(end\s+else\s+if|else\s+if|if)\s*\(/ && /begin\s*:\s*g_/) { next }
      if (/^\s*(logic|wire|reg|localparam|parameter|typedef|input|output|function|task)\b/ || /^\s*\w+_[te]\s+\w/ || /^\s*\w+(\s*#\s*\(|\s+u_\w+\s*\()/) {
        $cont_decl = 1 unless /;\s*$/; next
      }
      next if /^\s*\./ || /^\s*\)\s*u_\w+/ || /^\s*\)/ && !/[=!<>+&|^~?-]/;
      next if /^\s*(a_\w+\s*:|assert|assume|cover|property|endproperty|\$)/;
      $text = $_; $text =~ s/^\s+//; $text =~ s/\s+$//;
      if ($text =~ /^(end\s+else\s+if|else\s+if|if|case|unique\s+case|priority\s+case)\s*\(/) { $kind = "cond"; $stmt = "" }
      elsif ($text =~ /^(assign\s+)?([\w.\[\]:+\-\x27 ()]+?)\s*(<=|=)\s*(?!=)/ && $text !~ $decl) { $kind = "stmt"; $stmt = $2 }
      elsif ($text =~ /^[\w\x27]+(\s*,\s*[\w\x27]+)*\s*:\s*(\S.*)$/ && $text !~ /^default\s*:\s*$/) { $kind = "stmt"; ($stmt) = $2 =~ /^([\w.\[\]]+)/; $stmt //= "" }
      elsif ($open) { $kind = "cont" }
      else { next }
      if ($kind eq "cont") { $class = $open_class }
      elsif ($kind eq "cond") { $class = "control" }
      else { $stmt =~ s/\[.*//; $stmt =~ s/^.*\.//; $class = ($stmt =~ /data/) ? "data" : ($stmt =~ $ctl) ? "control" : "data" }
      $open = ($kind eq "cond") ? 0 : ($text !~ /;\s*$/);
      $open_class = $class;
      # Leave out data defaults and data reset values, which are mostly overwritten before use
      next if $class eq "data" && $text =~ /^[\w.\[\]]+\s*(<=|=)\s*(\x27[01]|1\x27b[01]|\x27\{default:\s*\x27[01]\})\s*;$/;
      print "$ARGV\t$n\t$class\t$text\n";
      $open = 0 if $kind eq "cont" && $text =~ /;\s*$/;
    ' "rtl/$file"
  done
}

# List the fault sites of one line as operator and occurrence, one a row
sites() {
  perl -e '
    my $t = $ARGV[0];
    my @ops = (
      ["eq_to_ne",    qr/ == /],
      ["ne_to_eq",    qr/ != /],
      ["lt_to_le",    qr/ < /],
      ["gt_to_ge",    qr/ > /],
      ["ge_to_gt",    qr/ >= /],
      ["add_to_sub",  qr/ \+ /],
      ["sub_to_add",  qr/ - /],
      ["and_to_or",   qr/ & /],
      ["or_to_and",   qr/ \| /],
      ["land_to_lor", qr/ && /],
      ["lor_to_land", qr/ \|\| /],
      ["bit_swap",    qr/(?:1\x27b[01]|(?<![\w\x27])\x27[01](?!\w))/],
      ["drop_not",    qr/(?:~(?=[\w(])|!(?=[\w(]))/],
      ["shift_swap",  qr/(?:<<<|>>>|<<|>>)(?!=)/],
      ["index_plus1", qr/\[[a-z_][\w.]*\]/],
      ["const_plus1", qr/(?:\x27d\d+|\x27\(\d+\)|\[\d+\])/],
    );
    # Mutate the right-hand side only, which also keeps non-blocking assignments out of the relational operators
    (my $body = $t) =~ s/^(assign\s+)?[\w.\[\]:+\-\x27 ()]+?\s*(<=|=)\s(?!=)//;
    my $off = length($t) - length($body);
    if ($t =~ /^((end\s+)?else\s+)?if\s*\(/) {
      print "negate_if\t0\t0\n";
    }
    for my $op (@ops) {
      my ($name, $re) = @$op;
      my $k = 0;
      while ($body =~ /$re/g) {
        my $at = $-[0] + $off;
        # Leave the widths of casts alone
        next if substr($body, $+[0]) =~ /^[\w\s+\-*]*\)\x27/;
        print "$name\t$k\t$at\n";
        $k++;
      }
    }
  ' -- "$1"
}

# Apply one fault at a character position of a line
apply() {
  perl -e '
    my ($t, $op, $at) = @ARGV;
    my $head = substr($t, 0, $at);
    my $tail = substr($t, $at);
    my %swap = ("eq_to_ne" => [" == ", " != "], "ne_to_eq" => [" != ", " == "],
                "lt_to_le" => [" < ", " <= "], "gt_to_ge" => [" > ", " >= "],
                "ge_to_gt" => [" >= ", " > "], "add_to_sub" => [" + ", " - "],
                "sub_to_add" => [" - ", " + "], "and_to_or" => [" & ", " | "],
                "or_to_and" => [" | ", " & "], "land_to_lor" => [" && ", " || "],
                "lor_to_land" => [" || ", " && "]);
    if ($op eq "negate_if") {
      $t =~ s/^((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?$/$1(!($2))$3/ or die "no condition in $t\n";
      print $t;
      exit 0;
    }
    if (exists $swap{$op}) {
      my ($from, $to) = @{$swap{$op}};
      $tail =~ s/^\Q$from\E/$to/ or die "no $op at $at\n";
    } elsif ($op eq "bit_swap") {
      $tail =~ s/^(1\x27b|\x27)([01])/$1 . (1 - $2)/e or die;
    } elsif ($op eq "drop_not") {
      $tail =~ s/^[~!]// or die;
    } elsif ($op eq "shift_swap") {
      $tail =~ s/^(<<<|>>>|<<|>>)/(my $x = $1) =~ tr{<>}{><}; $x/e or die;
    } elsif ($op eq "index_plus1") {
      $tail =~ s/^\[([^\]]+)\]/[$1 + 1]/ or die;
    } elsif ($op eq "const_plus1") {
      $tail =~ s/^(\x27d|\x27\(|\[)(\d+)/$1 . ($2 + 1)/e or die;
    }
    print $head . $tail;
  ' -- "$@"
}

# Draw rows for one unit and class: unit, files, class, count, test, seed, first id
draw_rows() {
  local unit=$1 files=$2 class=$3 count=$4 test=$5 seed=$6 next=$7
  local -a list
  IFS=, read -r -a list <<<"$files"
  local pool
  pool=$(candidates "${list[@]}" | awk -F'\t' -v c="$class" '$3 == c' |
    while IFS=$'\t' read -r file line cls text; do
      if cat "$table" "$removed" 2>/dev/null |
        awk -F'\t' -v f="rtl/${file##*/}" -v l="$line" '$3 == f && $4 == l {found = 1} END {exit !found}'; then
        continue
      fi
      if [[ -n $(sites "$text") ]]; then
        printf '%s\t%s\t%s\t%s\n' "$file" "$line" "$cls" "$text"
      fi
    done)
  if [[ -z $pool ]]; then
    echo "draw: no candidate line left for $unit $class" >&2
    return 1
  fi
  echo "draw: $unit $class, $(wc -l <<<"$pool") candidate lines, drawing $count" >&2
  shuf -n "$count" --random-source=<(seeded "$seed") <<<"$pool" |
    while IFS=$'\t' read -r file line cls text; do
      local pick op at new
      pick=$(sites "$text" | shuf -n 1 --random-source=<(seeded "$seed-$file-$line"))
      op=$(cut -f1 <<<"$pick")
      at=$(cut -f3 <<<"$pick")
      new=$(apply "$text" "$op" "$at")
      printf 'm%02d\t%s\trtl/%s\t%s\t%s\t%s\t%s\t%s\t%s\tnot run\n' \
        "$next" "$unit" "${file##*/}" "$line" "$text" "$new" "$op" "$cls" "$test"
      next=$((next + 1))
    done
}

# Find the row of a unit
unit_row() {
  local row
  for row in "${units[@]}" "${spad_units[@]}" "${chirp_units[@]}"; do
    if [[ $(awk '{print $1}' <<<"$row") == "$1" ]]; then
      echo "$row"
      return 0
    fi
  done
  echo "draw: unknown unit $1" >&2
  return 1
}

if [[ ${1:-} == --list ]]; then
  read -r unit files _ <<<"$(unit_row "$2")"
  IFS=, read -r -a list <<<"$files"
  candidates "${list[@]}"
  exit 0
fi

if [[ ${1:-} == --remove ]]; then
  [[ $# -eq 3 ]] || { echo "usage: $0 --remove ID REASON" >&2; exit 2; }
  row=$(awk -F'\t' -v id="$2" '$1 == id' "$table")
  [[ -n $row ]] || { echo "draw: no row $2" >&2; exit 1; }
  [[ -f $removed ]] || printf '# Rows taken out of the mutant table\nid\tunit\tfile\tline\told\tnew\toperator\tclass\ttest\treason\n' >"$removed"
  cut -f1-9 <<<"$row" | tr -d '\n' >>"$removed"
  printf '\t%s\n' "$3" >>"$removed"
  awk -F'\t' -v id="$2" '$1 != id' "$table" >"$table.tmp" && mv "$table.tmp" "$table"
  echo "draw: $2 removed ($3)"
  exit 0
fi

if [[ ${1:-} == --add ]]; then
  [[ $# -eq 3 || $# -eq 4 ]] || { echo "usage: $0 --add UNIT control|data [FILE]" >&2; exit 2; }
  [[ -f $table ]] || { echo "draw: no table yet, run without --add first" >&2; exit 1; }
  read -r unit files _ _ test <<<"$(unit_row "$2")"
  if [[ $# -eq 4 ]]; then
    [[ -f rtl/$4 ]] || { echo "draw: no file rtl/$4" >&2; exit 1; }
    files=$4
  fi
  last=$(cat "$table" "$removed" 2>/dev/null |
    awk -F'\t' '/^m[0-9]/ {sub(/^m/, "", $1); if ($1 + 0 > n) n = $1 + 0} END {print n + 0}')
  echo "draw: adding one $3 row for $unit as m$(printf %02d $((last + 1)))"
  draw_rows "$unit" "$files" "$3" 1 "$test" "$unit-$3-add$((last + 1))" $((last + 1)) >>"$table"
  exit 0
fi

if [[ ${1:-} == --spad ]]; then
  [[ -f $table ]] || { echo "draw: no table yet, run without --spad first" >&2; exit 1; }
  if awk -F'\t' '$2 ~ /^spad_/ {found = 1} END {exit !found}' "$table" "$removed" 2>/dev/null; then
    echo "draw: the SPAD rows are drawn already, kept as drawn (use --add for more)"
    exit 0
  fi
  next=$(cat "$table" "$removed" 2>/dev/null |
    awk -F'\t' '/^m[0-9]/ {sub(/^m/, "", $1); if ($1 + 0 > n) n = $1 + 0} END {print n + 1}')
  echo "draw: appending the SPAD rows from m$next"
  for row in "${spad_units[@]}"; do
    read -r unit files control data test <<<"$row"
    draw_rows "$unit" "$files" control "$control" "$test" "$unit-control" "$next" >>"$table"
    next=$((next + control))
    draw_rows "$unit" "$files" data "$data" "$test" "$unit-data" "$next" >>"$table"
    next=$((next + data))
  done
  echo "draw: $(awk -F'\t' '$2 ~ /^spad_/' "$table" | wc -l) SPAD rows written"
  exit 0
fi

if [[ ${1:-} == --chirp ]]; then
  [[ -f $table ]] || { echo "draw: no table yet, run without --chirp first" >&2; exit 1; }
  if awk -F'\t' '$2 ~ /^chirp_/ {found = 1} END {exit !found}' "$table" "$removed" 2>/dev/null; then
    echo "draw: the chirp rows are drawn already, kept as drawn (use --add for more)"
    exit 0
  fi
  next=$(cat "$table" "$removed" 2>/dev/null |
    awk -F'\t' '/^m[0-9]/ {sub(/^m/, "", $1); if ($1 + 0 > n) n = $1 + 0} END {print n + 1}')
  echo "draw: appending the chirp rows from m$next"
  for row in "${chirp_units[@]}"; do
    read -r unit files control data test <<<"$row"
    draw_rows "$unit" "$files" control "$control" "$test" "$unit-control" "$next" >>"$table"
    next=$((next + control))
    draw_rows "$unit" "$files" data "$data" "$test" "$unit-data" "$next" >>"$table"
    next=$((next + data))
  done
  echo "draw: $(awk -F'\t' '$2 ~ /^chirp_/' "$table" | wc -l) chirp rows written"
  exit 0
fi

if [[ -f $table ]]; then
  echo "draw: $table exists with $(grep -c '^m[0-9]' "$table") rows, kept as drawn (use --add for more)"
  exit 0
fi

# Draw every unit's rows
echo "draw: writing $table"
tmp=$(mktemp)
trap 'rm -f "$tmp"' EXIT
next=1
for row in "${units[@]}"; do
  read -r unit files control data test <<<"$row"
  draw_rows "$unit" "$files" control "$control" "$test" "$unit-control" "$next" >>"$tmp"
  next=$((next + control))
  draw_rows "$unit" "$files" data "$data" "$test" "$unit-data" "$next" >>"$tmp"
  next=$((next + data))
done
{
  echo "$header"
  echo "$columns"
  cat "$tmp"
} >"$table"
echo "draw: $(grep -c '^m[0-9]' "$table") rows written"
