#!/usr/bin/env bash
# usage: dv/mutants/draw.sh COUNT [EXCLUDED_FILE...]
# DRAW_MATCH, a perl pattern over "FILE:TEXT", keeps only the lines that match it
set -euo pipefail
cd "$(dirname "$0")/../.."
count=${1:?count}
shift
excluded=" $* "
match=${DRAW_MATCH:-}
table=dv/mutants/mutants.tsv
operators=dv/mutants/operators.txt
seed=natchez-fe-mutants
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# default test per file
test_of() {
  case $1 in
    rtl/bpu/nfe_succ.sv) echo tb-succ ;;
    rtl/bpu/* | rtl/common/nfe_ram_1rw.sv) echo bpu-tb ;;
    rtl/common/nfe_sklansky_add.sv) echo sklansky-tb ;;
    rtl/common/nfe_ram_1r1w.sv) echo tb-prim ;;
    rtl/ftq/* | rtl/ctrl/*) echo ftq-smoke ;;
    rtl/fetch/nfe_itlb.sv) echo fetch-smoke ;;
    rtl/fetch/nfe_pmp.sv) echo "case tb_itlb_pmp" ;;
    rtl/fetch/*) echo tb-icache ;;
    rtl/decode/nfe_align.sv | rtl/decode/nfe_predecode.sv) echo decode-smoke ;;
    rtl/decode/*) echo tb-decode ;;
    rtl/uoc/*) echo tb-uoc ;;
    *) echo "harness --random 5000 --seed 7 --interrupts 20 --debug-halts 5" ;;
  esac
}

if [ ! -f "$table" ]; then
  printf '# deliberate test bugs: each row is applied to a copy of the repository under build/mutants, never to rtl/\n' >"$table"
  printf 'id\tfile\tline\tunit\tclass\toperator\told\tnew\ttest\tstatus\tnote\n' >>"$table"
fi

files=()
for file in rtl/{bpu,ftq,ctrl,fetch,decode,uoc,common}/*.sv; do
  [[ $excluded == *" $file "* ]] || files+=("$file")
done

# eligible statements with the first operator that applies
perl -e '
  open(my $ops, "<", shift) or die;
  my $match = shift;
  my @ops;
  while (<$ops>) {
    chomp;
    next if /^#/;
    my ($name, $pattern, $replacement) = split /\t/, $_, 3;
    $replacement =~ s/\\([&|])/$1/g;
    push @ops, [$name, $pattern, $replacement // ""];
  }
  my $declaration = qr/^\s*((input|output|inout|logic|wire|bit|int|integer|genvar|localparam|parameter|typedef|module|endmodule|import|function|endfunction|package|endpackage|for|case|always\w*|[a-z_]+_[te]|nfe_\w+)\b|[.`)}])/;
  my $control = qr/\bif\b|[._]v\b|_v_|valid|ready|ptr|lap|state|redirect|commit|cm_|train|tr_|flush|full|empty|take|adv|accept|stall|halt|wait|busy|pending|hit|miss|match|rst|\bwr\b|wr_i|bypass|touch|fence|kill|done|req|resp/i;
  for my $file (@ARGV) {
    open(my $in, "<", $file) or die;
    while (my $line = <$in>) {
      chomp $line;
      next if $line =~ m{//|/\*|\$|begin\s*:|\b(assert|cover|assume)\b} || $line =~ $declaration || $line !~ /\S/;
      (my $old = $line) =~ s/^\s+//;
      next if $match ne "" && "$file:$old" !~ /$match/;
      for my $op (@ops) {
        my ($name, $pattern, $replacement) = @$op;
        next unless $old =~ /$pattern/;
        my @group = ($1, $2);
        (my $text = $replacement) =~ s/\\([12])/$group[$1 - 1]/g;
        (my $new = $old) =~ s/$pattern/$text/;
        next if $new eq $old;
        my $class = ($old =~ $control || $old =~ /^\w+_q\s*<= (\x27[01]|\d*\x27[bdh]\w+);/) ? "control" : "data";
        print join("\t", $class, $file, $., $name, $old, $new), "\n";
        last;
      }
    }
  }' "$operators" "$match" "${files[@]}" >"$work/eligible"

# skip lines already in the table
awk -F'\t' 'NR == FNR { if ($1 ~ /^[0-9]+$/) seen[$2 "\t" $3 "\t" $7] = 1; next } !(($2 "\t" $3 "\t" $5) in seen)' \
  "$table" "$work/eligible" >"$work/fresh"

# one shuffle per class from a fixed stream
stream() { openssl enc -aes-256-ctr -md sha256 -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }
control=$((count / 2))
grep -P '^control\t' "$work/fresh" | shuf --random-source=<(stream) | head -n "$control" >"$work/picked" || true
grep -P '^data\t' "$work/fresh" | shuf --random-source=<(stream) | head -n "$((count - control))" >>"$work/picked" || true

# append
next_id=$(awk -F'\t' '$1 ~ /^[0-9]+$/ && $1 > max { max = $1 } END { print max + 1 }' "$table")
while IFS=$'\t' read -r class file line name old new; do
  unit=${file#rtl/}
  unit=${unit%%/*}
  printf '%d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\tdrawn\t\n' "$next_id" "$file" "$line" "$unit" "$class" "$name" \
    "$old" "$new" "$(test_of "$file")" >>"$table"
  next_id=$((next_id + 1))
done <"$work/picked"
echo "$(wc -l <"$work/picked") rows added to $table"
