#!/usr/bin/env bash
# ============================================================================
# mutants_draw.sh : draw mutant lines and their faults into the table
# ============================================================================

set -euo pipefail

count=${1:-30}
seed=${2:-congaree}
root=$(cd "$(dirname "$0")/.." && pwd)
table=${MUTANT_TABLE:-dv/mutants.tsv}
cd "$root"

# The slice's table draws over the slice's units and names the slice's tests
case $table in
  dv/slc/*) block=slc prefix=cghn_slc_ ;;
  *) block= prefix=cghn_ ;;
esac

if [ -n "${MUTANT_SOURCES:-}" ]; then
  read -r -a sources <<< "$MUTANT_SOURCES"
else
  sources=()
  for file in rtl/${block:+$block/}${prefix}*.sv; do
    [[ $file == *_pkg.sv || $file == *_top.sv ]] || sources+=("$file")
  done
fi
if [ ${#sources[@]} -eq 0 ] || [ ! -f "${sources[0]}" ]; then
  echo "mutants_draw: no unit sources found" >&2
  exit 1
fi
if [ ! -f "$table" ]; then
  echo "mutants_draw: $table is missing" >&2
  exit 1
fi
if ! command -v openssl > /dev/null; then
  echo "mutants_draw: openssl is needed for the random stream" >&2
  exit 1
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# ============================================================================
# Operators
# ============================================================================

# One Perl program finds the operators that fit a line (scan) and applies
# one of them (apply). Control lines assign state, enables, valid, ready or
# a next state inside always_ff or always_comb. Reset branches are left out,
# because a fault there is caught by any test.
fault_program='
  use strict;
  use warnings;
  my $paren   = qr/(\((?:[^()]++|(?-1))*\))/;
  my $operand = qr/!?\s*(?:[\w.]+(?:\[[^\]]*\])*|(\((?:[^()]++|(?-1))*\)))/;
  my $assign  = qr/([\w.]+)((?:\[[^\]]*\])*\s*(?:<=|(?<![=!<>])=(?!=))\s*)([^;]*?)\s*;\s*$/;
  my $number  = qr/^(?:\d*\x27[sS]?[bBdDhHoO]?[0-9a-fA-F_xXzZ]+|\d+)$/;
  my $control = qr/(?:^|[_.])(?:state|valid|ready|en|enable|next|busy|pending|full|empty|grant|ack|stall|hold|fence|credit)(?:[_.]|$)/;
  my $flag    = qr/(?:^|[_.])(?:valid|ready|en|enable|busy|pending|full|empty|ack|stall)(?:[_.]|$)/;
  my $valid   = qr/(?:^|[_.])valid(?:[_.]|$)/;
  my $literal = qr/(\d+)\x27d(\d+)|((?:[<>]=?|==|!=|\+|-)\s*)(\d+)\b(?!\x27)/;

  # Text inside brackets is masked, so that widths and indices keep their
  # constants.
  sub unbracketed {
    my ($code) = @_;
    my $depth = 0;
    return join "", map {
      $depth++ if $_ eq "[";
      my $char = $depth ? "#" : $_;
      $depth-- if $_ eq "]" && $depth;
      $char;
    } split //, $code;
  }
  my $skip    = qr/^\s*(?:input|output|inout|localparam|parameter|typedef|import|module|endmodule|function|endfunction|task|endtask|package|logic|wire|reg|bit|int|genvar|assert|assume|cover|property|endproperty|sequence|for|`)|\$(?:error|fatal|warning|info|display)|\brst_n\b/;

  sub fits {
    my ($code, $in_always) = @_;
    my @ops;
    my ($lhs, $op, $rhs) = $code =~ $assign;
    push @ops, "invert_condition" if $code =~ /\bif\s*\(/;
    push @ops, "and_to_or" if $code =~ /&&/;
    push @ops, "or_to_and" if $code =~ /\|\|/;
    push @ops, "eq_to_ne" if $code =~ /(?<![=!<>])==(?!=)/;
    push @ops, "ne_to_eq" if $code =~ /(?<![!=])!=(?!=)/;
    push @ops, "constant_plus_one" if unbracketed($code) =~ $literal;
    push @ops, "drop_enable_term" if $code =~ /&&\s*$operand/;
    push @ops, "drop_negation" if $code =~ /!(?!=)\s*[\w(]/;
    if (defined $lhs && $rhs !~ $number) {
      push @ops, "invert_value" if $in_always && $lhs =~ $flag;
      push @ops, "stuck_low", "stuck_high" if $lhs =~ $valid;
    }
    my $is_control = (defined $lhs && $in_always && $lhs =~ $control) ? 1 : 0;
    return ($is_control, @ops);
  }

  sub apply {
    my ($text, $op) = @_;
    my ($code, $comment) = ($text =~ /^(.*?)(\s*\/\/.*)?$/);
    $comment //= "";
    if    ($op eq "invert_condition") { $code =~ s/\bif\s*$paren/if (!$1)/ }
    elsif ($op eq "and_to_or")        { $code =~ s/&&/||/ }
    elsif ($op eq "or_to_and")        { $code =~ s/\|\|/&&/ }
    elsif ($op eq "eq_to_ne")         { $code =~ s/(?<![=!<>])==(?!=)/!=/ }
    elsif ($op eq "ne_to_eq")         { $code =~ s/(?<![!=])!=(?!=)/==/ }
    elsif ($op eq "constant_plus_one" && unbracketed($code) =~ $literal) {
      my ($start, $end) = ($-[0], $+[0]);
      my $value = defined $1
        ? do { my $v = $2 + 1; $v = $2 - 1 if $v >= 2 ** $1; "$1\x27d$v" }
        : $3 . ($4 + 1);
      substr($code, $start, $end - $start) = $value;
    }
    elsif ($op eq "drop_enable_term") { $code =~ s/\s*&&\s*$operand// }
    elsif ($op eq "drop_negation")    { $code =~ s/!(?!=)\s*(?=[\w(])// }
    elsif ($op eq "invert_value")     { $code =~ s/$assign/$1$2~($3);/ }
    elsif ($op eq "stuck_low")        { $code =~ s/$assign/$1$2\x270;/ }
    elsif ($op eq "stuck_high")       { $code =~ s/$assign/$1$2\x271;/ }
    return $code . $comment;
  }

  my $mode = shift @ARGV;
  if ($mode eq "apply") {
    print apply($ENV{TEXT}, $ENV{OPERATOR});
    exit 0;
  }
  for my $file (@ARGV) {
    # A moved line is found again by its text, so a text that the file holds
    # twice is never drawn.
    my %copies;
    open(my $in, "<", $file) or die "cannot read $file\n";
    while (my $text = <$in>) {
      $text =~ s/^\s+|\s+$//g;
      $copies{$text}++;
    }
    close($in);
    open($in, "<", $file) or die "cannot read $file\n";
    my ($in_comment, $in_always, $depth, $opened, $reset_depth) = (0, 0, 0, 0, -1);
    while (my $text = <$in>) {
      chomp $text;
      my $code = $text;
      if ($in_comment) {
        if ($code =~ s/^.*?\*\///) { $in_comment = 0 } else { next }
      }
      $code =~ s/\/\*.*?\*\///g;
      $in_comment = 1 if $code =~ s/\/\*.*$//;
      $code =~ s/\/\/.*$//;

      # Block tracking
      if ($code =~ /\balways_(?:ff|comb)\b/) { ($in_always, $depth, $opened) = (1, 0, 0) }
      my $always_line = $in_always;
      my $reset_open = $reset_depth >= 0;
      if ($in_always) {
        $reset_depth = $depth if $code =~ /\bif\s*\(\s*!\s*rst_n\s*\)\s*begin\b/;
        for my $word ($code =~ /\b(begin|end)\b/g) {
          if ($word eq "begin") {
            ($depth, $opened) = ($depth + 1, 1);
          } else {
            $depth--;
            $reset_depth = -1 if $depth <= $reset_depth;
          }
        }
        $in_always = 0 if ($opened && $depth <= 0) || (!$opened && $code =~ /;/);
      }
      my $reset_line = $reset_open && $reset_depth >= 0;
      next if $reset_line || $code !~ /\S/ || $code =~ $skip || $text =~ /\t/;
      next if !$always_line && $code =~ /\b(?:if|else)\b.*\bbegin\s*:/;

      my ($is_control, @ops) = fits($code, $always_line);
      next unless @ops;
      (my $trimmed = $text) =~ s/^\s+|\s+$//g;
      next if $copies{$trimmed} > 1;
      print join("\t", $file, $., $is_control, $trimmed, join(",", @ops)), "\n";
    }
    close($in);
  }
'

# Each candidate is printed as file, line, control (1 or 0), text and the
# operators that fit it.
perl -e "$fault_program" scan "${sources[@]}" > "$work/candidates"

# A draw over one change keeps only the lines that git blame gives to the
# commits of MUTANT_CHANGES, a list of revision ranges such as ABC^!.
if [ -n "${MUTANT_CHANGES:-}" ]; then
  read -r -a ranges <<< "$MUTANT_CHANGES"
  for range in "${ranges[@]}"; do
    git rev-list "$range" || { echo "mutants_draw: bad range $range" >&2; exit 1; }
  done > "$work/commits"
  for file in "${sources[@]}"; do
    git blame --porcelain -- "$file" | awk -v file="$file" '
      NR == FNR { wanted[$1] = 1; next }
      length($1) == 40 && $1 ~ /^[0-9a-f]+$/ && ($1 in wanted) { print file "\t" $3 }' \
      "$work/commits" -
  done > "$work/changed"
  awk -F'\t' 'NR == FNR { changed[$1 "\t" $2] = 1; next }
              ($1 "\t" $2) in changed' "$work/changed" "$work/candidates" \
    > "$work/candidates.changed"
  mv "$work/candidates.changed" "$work/candidates"
fi

# Lines already in the table are not drawn again, at their drawn number or,
# for a row whose line has moved since, by the text that the row holds.
awk -F'\t' 'NR == FNR { if ($1 !~ /^(#|id$)/) { seen[$2 "\t" $3] = 1; held[$2 "\t" $4] = 1 }
                         next }
            !(($1 "\t" $2) in seen) && !(($1 "\t" $4) in held)' "$table" "$work/candidates" \
  > "$work/fresh"

# ============================================================================
# Tests
# ============================================================================

# A line goes to the testbench of its unit where there is one. Otherwise it
# goes to the run whose coverage data hits it most often, a unit testbench
# before a top-level test, and a line that no run reaches to random_mix.
# Each data file is named after its run: unit.TEST.dat, top.TEST.BUILD.SEED.dat
# or, for the slice, slc.TEST.BUILD.SEED.dat.
coverage=${MUTANT_COVERAGE:-build/test/verilator/coverage}
test_program='
  my ($file, $line, @data) = @ARGV;
  my ($best, $most) = ("-", 0);
  for my $data (@data) {
    my ($name) = $data =~ m{(?:^|/)(?:unit|top|slc)\.([^.]+)\.};
    open(my $in, "<", $data) or next;
    my $hits = 0;
    while (my $text = <$in>) {
      next unless $text =~ /^C \x27(.*)\x27 (\d+)$/;
      my ($keys, $count) = ($1, $2);
      my %field = map { split /\x02/, $_, 2 } grep { /\x02/ } split /\x01/, $keys;
      next unless ($field{f} // "") eq $file && ($field{t} // "") =~ /^(line|branch)$/;
      my @lines = ($field{l});
      for my $range (split /,/, $field{S} // "") {
        my ($first, $last) = $range =~ /^(\d+)(?:-(\d+))?$/ or next;
        push @lines, $first .. ($last // $first);
      }
      $hits += $count if grep { $_ == $line } @lines;
    }
    close($in);
    ($best, $most) = ($name, $hits) if $hits > $most;
  }
  print "$best\n";
'

test_of_line() {
  local unit test=-
  unit=$prefix$(basename "$1" .sv | sed "s/^$prefix//; s/^ing_.*/ingress/; s/^fen_.*/fence/;
    s/^snp_.*/snoop/; s/^trk_.*/tracker/; s/^tag_.*/tag/; s/^\(sf\|mem\)_.*/\1/")
  for list in dv/${block:+$block/}unit/*/tb_"$unit".f; do
    [ -f "$list" ] && test=tb_$unit
  done

  # A file with a testbench of its own goes to that testbench
  for list in dv/${block:+$block/}unit/*/tb_"$(basename "$1" .sv)".f; do
    [ -f "$list" ] && test=tb_$(basename "$1" .sv)
  done
  if [ "$test" = - ]; then
    test=$(perl -e "$test_program" "$1" "$2" "$coverage"/unit.${block:+tb_$prefix}*.dat)
  fi
  if [ "$test" = - ]; then
    test=$(perl -e "$test_program" "$1" "$2" "$coverage"/"${block:-top}".*.dat)
  fi
  if [ "$test" = - ]; then
    echo "mutants_draw: no run reaches $1:$2, random_mix named" >&2
    test=random_mix
  fi
  echo "$test"
}

# ============================================================================
# Draw
# ============================================================================

random_bytes() {
  openssl enc -aes-256-ctr -pass "pass:$seed-$1" -nosalt -pbkdf2 \
    < /dev/zero 2> /dev/null
}

# Half of the count comes from control lines. The rest comes from every line
# left, control or not, unless MUTANT_REST=other keeps it to the other lines,
# which an added draw needs to restore the balance of a table.
rest=${MUTANT_REST:-all}
case $rest in
  all) rest_kind='$3 == 0 || $3 == 1' ;;
  other) rest_kind='$3 == 0' ;;
  *) echo "mutants_draw: MUTANT_REST is all or other, not $rest" >&2; exit 1 ;;
esac

control_count=$(( count / 2 ))
awk -F'\t' '$3 == 1' "$work/fresh" \
  | shuf -n "$control_count" --random-source=<(random_bytes control) \
  > "$work/drawn"
other_count=$(( count - $(wc -l < "$work/drawn") ))
grep -v -x -F -f "$work/drawn" "$work/fresh" \
  | awk -F'\t' "$rest_kind" \
  | shuf -n "$other_count" --random-source=<(random_bytes other) \
  >> "$work/drawn" || true

if [ ! -s "$work/drawn" ]; then
  echo "mutants_draw: no line left to draw" >&2
  exit 1
fi

# ============================================================================
# Faults
# ============================================================================

# The operator of a line is chosen by a checksum of its place and the seed,
# so a draw can be repeated.
next_id=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n }
                      END { print max + 1 }' "$table")

while IFS=$'\t' read -r file line _ text operators; do
  IFS=, read -r -a choices <<< "$operators"
  sum=$(printf '%s:%s:%s' "$seed" "$file" "$line" | cksum | cut -d ' ' -f 1)
  operator=${choices[$(( sum % ${#choices[@]} ))]}

  new=$(OPERATOR="$operator" TEXT="$text" perl -e "$fault_program" apply)
  if [ "$new" = "$text" ]; then
    echo "mutants_draw: $operator left $file:$line unchanged, skipped" >&2
    continue
  fi

  test=$(test_of_line "$file" "$line")

  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" \
    "$text" "$new" "$test" drawn no >> "$table"
  echo "m$(printf '%02d' "$next_id") $file:$line $operator"
  next_id=$(( next_id + 1 ))
done < "$work/drawn"
