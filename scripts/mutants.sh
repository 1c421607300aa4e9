#!/bin/bash
# one-line rtl mutants: draw rows into the table, run them against their tests
set -u
cd "$(dirname "$0")/.." || exit 2

TABLE=dv/mutants/table.tsv
UNITS=dv/mutants/units.txt
WAIVERS=dv/mutants/waivers.tsv
RETIRED=dv/mutants/retired.tsv
WORK=${MUTANT_WORK:-build/mutants}
JOBS=${MUTANT_JOBS:-2}
# the run limit counts CPU seconds, the wall-time limit stops a run that waits without using them
TIMEOUT=${MUTANT_TIMEOUT:-300}
WALL=${MUTANT_WALL:-$((TIMEOUT * 3))}
RESULTS=${MUTANT_RESULTS:-build/results}
# extra make variables for the mutant builds, which favour build time over simulation speed
# and leave out coverage
BUILD_VARS=${MUTANT_BUILD_VARS:-SUBCH_CFLAGS=-O0 SUBCH_GROUPS=0 COVERAGE=0}
HEADER=$'id\tunit\tfile\tline\tkind\told\tnew\ttest'

die() {
  echo "mutants: $*" >&2
  exit 2
}

# fixed operator list, the first operator found in the code part of the line wins
# parenthesized groups of parameters, macros and numbers alone are elaboration constants and
# are masked, so an operator inside one is never mutated, and a select on one is passed over
mutate() {
  LINE="$1" perl -e '
    my $line = $ENV{LINE};
    my ($code, $comment) = ($line, "");
    ($code, $comment) = ($1, $2) if $line =~ m{^(.*?)(//.*)$};

    # mask constant groups, innermost first, a group holding a signal keeps the groups around it live
    my $work = $code;
    my $mask = $code;
    while ($work =~ /\(([^()]*)\)/) {
      my ($from, $to, $inner) = ($-[0], $+[0], $1);
      (my $bare = $inner) =~ s/\d*\x27[sS]?[bdhoBDHO][0-9a-fA-F_xXzZ]+//g;
      my $port = (substr($code, 0, $from) =~ /\.\w+\s*$/);
      my $live = $port || ($bare =~ /[a-z\x02]/);
      my $fill = $live ? "\x02" : "\x01";
      substr($work, $from, $to - $from) = $fill x ($to - $from);
      substr($mask, $from, $to - $from) = "\x01" x ($to - $from) unless $live;
    }
    # a select on a constant keeps one branch at elaboration, so neither side is a fault
    exit 1 if $mask =~ /\x01\s*\?/;

    my @ops = (
      [qr/==/, "!="],
      [qr/!=/, "=="],
      [qr/&&/, "||"],
      [qr/\|\|/, "&&"],
      [qr/(?<![<>=!])<(?![<=])/, "<="],
      [qr/(?<![<>=-])>(?![>=])/, ">="],
      [qr/\+ 1(?![\w\x27])/, "+ 2"],
      [qr/- 1(?![\w\x27])/, "- 0"],
      [qr/1\x27b1/, "1\x27b0"],
      [qr/1\x27b0/, "1\x27b1"],
      [qr/~/, ""],
      [qr/!(?!=)/, ""],
      [qr/(?<![&~])&(?!&)/, "|"],
      [qr/(?<![|~])\|(?!\|)/, "&"],
      [qr/(?<!~)\^(?!~)/, "|"],
    );
    for my $op (@ops) {
      my ($re, $to) = @$op;
      if ($mask =~ $re) {
        substr($code, $-[0], $+[0] - $-[0]) = $to;
        print $code . $comment;
        exit 0;
      }
    }
    # condition swap of a simple ternary
    if ($mask =~ /\?\s*([^?:;\[\]()\x01]+?)\s*:\s*([^?:;\[\]()\x01]+?)\s*([;)])/ && $1 ne $2) {
      my ($a_from, $a_to, $b_from, $b_to) = ($-[1], $+[1], $-[2], $+[2]);
      my ($first, $second) = (substr($code, $a_from, $a_to - $a_from), substr($code, $b_from, $b_to - $b_from));
      substr($code, $b_from, $b_to - $b_from) = $first;
      substr($code, $a_from, $a_to - $a_from) = $second;
      print $code . $comment;
      exit 0;
    }
    exit 1;
  '
}

# control: a condition, a select, or an assignment to a control-like name
kind_of() {
  LINE="$1" perl -e '
    my $code = $ENV{LINE};
    $code =~ s{//.*$}{};
    my $names = qr/(valid|ready|state|enable|_en\b|full|empty|count|ptr|grant|sel|busy|pending|urgent|mode|credit|age|stall|hit|match|req|ack|done|last|first|err|lock|apply|idle|wait|dep)/;
    if ($code =~ /\b(if|case[xz]?|while|for)\b/ || $code =~ /\?/) { print "control"; exit; }
    if ($code =~ /^\s*(?:assign\s+)?([A-Za-z_]\w*)/ && $1 =~ $names) { print "control"; exit; }
    print "data";
  '
}

# lines worth a mutant: code with an operator, no declaration, port, parameter, directive or comment alone
# lines outside inactive `ifdef branches (MUTANT_DEFINES lists the active macros)
candidates() {
  MUTANT_DEFINES=${MUTANT_DEFINES:-} perl -ne '
    BEGIN { %on = map { $_ => 1 } split " ", $ENV{MUTANT_DEFINES}; @live = (1); }
    if (/^\s*`(ifdef|ifndef)\s+(\w+)/) {
      my $taken = ($1 eq "ifdef") ? exists $on{$2} : !exists $on{$2};
      push @live, $live[-1] && $taken;
      push @taken, $taken;
      next;
    }
    if (/^\s*`else\b/) { $t = pop @taken; pop @live; push @live, $live[-1] && !$t; push @taken, 1; next; }
    if (/^\s*`endif\b/) { pop @live; pop @taken; next; }
    next unless $live[-1];
    # module headers and parameter lines hold constants, not logic
    if (/^\s*module\b/) { $header = 1; }
    if ($header) { $header = 0 if /\)\s*;/ || /^\s*module\s+\w+\s*;/; next; }
    next if /^\s*(parameter|localparam)\b/;
    # statements that only feed _unused nets have no load
    if ($unused || /^\s*(?:assign|wire)\b(?:\s*\[[^\]]*\])?\s*(?:\w+_unused|\{\s*\w+_unused(?:\s*,\s*\w+_unused)*\s*\})\s*=/) {
      ($code = $_) =~ s{//.*}{};
      $unused = $code !~ /;/;
      next;
    }
    next if /\t/ || /^\s*$/ || m{^\s*//} || /^\s*`/;
    next if /^\s*(endmodule|module|generate|endgenerate|begin|end|else|endcase|default)\b[^=]*$/;
    next if /^\s*(input|output|inout)\b/;
    # loop headers give out-of-range selects, which do not build
    next if /^\s*for\s*\(/;
    next if /^\s*(reg|wire|integer|genvar|parameter|localparam)\b[^=]*$/;
    print "$ARGV\t$.\n";
  } continue { if (eof) { close ARGV; @live = (1); @taken = (); $header = 0; $unused = 0; }' "$@"
}

# with MUTANT_SINCE set, only lines changed after that commit (git blame marks older ones with ^)
since_filter() {
  if [ -z "${MUTANT_SINCE:-}" ]; then
    cat
    return
  fi
  local file line
  while IFS=$'\t' read -r file line; do
    git blame -s -L "$line,$line" "$MUTANT_SINCE.." -- "$file" | grep -q '^\^' || printf '%s\t%s\n' "$file" "$line"
  done
}

next_id() {
  local last
  last=$(tail -n +2 "$TABLE" | cut -f1 | sed 's/^m//' | sort -n | tail -1)
  printf "m%03d" $((10#${last:-0} + 1))
}

cmd_draw() {
  local unit=$1 count=$2 test=${3:-$1}
  local files source want_control want_data got_control=0 got_data=0
  [ -f "$TABLE" ] || printf '%s\n' "$HEADER" > "$TABLE"
  # shellcheck disable=SC2206
  files=(rtl/"$unit"*.v)
  [ -e "${files[0]}" ] || die "no rtl/$unit*.v"

  # the random source depends only on the unit, so a draw can be repeated
  mkdir -p "$WORK"
  source=$WORK/random.$unit
  yes "$unit" | head -c 1M > "$source"
  # kinds are split so that the whole table comes as close to half control as the draw allows
  local rows have_control
  rows=$(tail -n +2 "$TABLE" | wc -l)
  have_control=$(tail -n +2 "$TABLE" | awk -F'\t' '$5 == "control"' | wc -l)
  want_control=$(((rows + count + 1) / 2 - have_control))
  [ "$want_control" -ge 0 ] || want_control=0
  [ "$want_control" -le "$count" ] || want_control=$count
  want_data=$((count - want_control))

  local picked=() file line text new kind
  while IFS=$'\t' read -r file line; do
    if awk -F'\t' -v f="$file" -v n="$line" '$3 == f && $4 == n { found = 1 } END { exit !found }' "$TABLE"; then
      continue
    fi
    text=$(sed -n "${line}p" "$file")
    new=$(mutate "$text") || continue
    [ "$new" != "$text" ] || continue
    kind=$(kind_of "$text")
    if [ "$kind" = control ] && [ $got_control -ge $want_control ]; then continue; fi
    if [ "$kind" = data ] && [ $got_data -ge $want_data ]; then continue; fi
    picked+=("$kind"$'\t'"$file"$'\t'"$line"$'\t'"$text"$'\t'"$new")
    if [ "$kind" = control ]; then got_control=$((got_control + 1)); else got_data=$((got_data + 1)); fi
    [ $((got_control + got_data)) -lt "$count" ] || break
  done < <(candidates "${files[@]}" | since_filter | shuf --random-source="$source")

  # one kind ran out, so fill from the other
  if [ $((got_control + got_data)) -lt "$count" ]; then
    while IFS=$'\t' read -r file line; do
      local row seen=0
      for row in "${picked[@]}"; do
        [ "$(cut -f2,3 <<< "$row")" = "$file"$'\t'"$line" ] && seen=1
      done
      [ $seen -eq 0 ] || continue
      awk -F'\t' -v f="$file" -v n="$line" '$3 == f && $4 == n { found = 1 } END { exit !found }' "$TABLE" && continue
      text=$(sed -n "${line}p" "$file")
      new=$(mutate "$text") || continue
      [ "$new" != "$text" ] || continue
      picked+=("$(kind_of "$text")"$'\t'"$file"$'\t'"$line"$'\t'"$text"$'\t'"$new")
      [ ${#picked[@]} -lt "$count" ] || break
    done < <(candidates "${files[@]}" | since_filter | shuf --random-source="$source")
  fi

  local row id
  for row in "${picked[@]}"; do
    id=$(next_id)
    IFS=$'\t' read -r kind file line text new <<< "$row"
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$kind" "$text" "$new" "$test" >> "$TABLE"
    echo "$id $kind $file:$line"
  done
  [ ${#picked[@]} -eq "$count" ] || echo "mutants: only ${#picked[@]} of $count lines in $unit" >&2
}

# the binary and plusargs of a test, as make would run it
test_command() {
  local test=$1 rtldir=$2 build=$3
  # shellcheck disable=SC2086
  make -n --no-print-directory BUILD="$build" RTLDIR="$rtldir" $BUILD_VARS "test-$test" 2>/dev/null |
    grep 'scripts/run_test.sh' | sed 's/^.*scripts\/run_test.sh//' | tail -1
}

build_binary() {
  local bin=$1 rtldir=$2 build=$3 log=$4
  # shellcheck disable=SC2086
  OBJCACHE=$PWD/scripts/objcache.sh MUTANT_OBJCACHE=$PWD/$WORK/objcache OBJCACHE_SCOPE=all \
    make --no-print-directory BUILD="$build" RTLDIR="$rtldir" JOBS=2 $BUILD_VARS "$bin" > "$log" 2>&1
}

# build one test against an rtl folder and run it, prints PASS, FAIL or NOBUILD
build_and_run() {
  local test=$1 rtldir=$2 build=$3 log=$4 line bin args
  line=$(test_command "$test" "$rtldir" "$build")
  [ -n "$line" ] || { echo NOTEST; return; }
  read -r _ bin args <<< "$line"
  if ! build_binary "$bin" "$rtldir" "$build" "$log.build"; then
    echo NOBUILD
    return
  fi
  # shellcheck disable=SC2086
  (
    ulimit -t "$TIMEOUT"
    exec timeout "$WALL" "$bin" $args
  ) > "$log" 2>&1
  local rc=$?
  # 124 from timeout, 152 from SIGXCPU at the CPU limit
  if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -q "^TEST FAILED" "$log"; then
    echo PASS
  elif [ $rc -eq 124 ] || [ $rc -eq 152 ]; then
    echo TIMEOUT
  else
    echo FAIL
  fi
}

# the tests of a row, comma separated, run in order on one build until one fails
run_tests() {
  local tests=$1 rtldir=$2 build=$3 logdir=$4 test result=NOTEST
  for test in ${tests//,/ }; do
    result=$(build_and_run "$test" "$rtldir" "$build" "$logdir/$test.log")
    echo "$test $result" >> "$logdir/tests"
    [ "$result" = PASS ] || break
  done
  echo "$result"
}

# Under make ci the rows start beside make test, which leaves MUTANT_AFTER once every unit test
# has run, so a baseline waits for the test's result until then.
wait_result() {
  [ -n "${MUTANT_AFTER:-}" ] || return 0
  while [ ! -s "$RESULTS/$1" ] && [ ! -e "$MUTANT_AFTER" ]; do
    sleep 10
  done
}

# the unmutated rtl must pass the test, or a kill means nothing
baseline() {
  # dir is set apart, because a local list expands every word before it assigns test
  local test=$1 dir result
  dir=$WORK/base/$test
  if [ -f "$dir/result" ]; then
    cat "$dir/result"
    return
  fi
  wait_result "$test"
  # a result of make test from this checkout serves as the baseline
  if [ -f "$RESULTS/$test" ] && [ -z "$(git status --porcelain -- rtl 2>/dev/null)" ]; then
    mkdir -p "$dir"
    cat "$RESULTS/$test" > "$dir/result"
    cat "$dir/result"
    return
  fi
  mkdir -p "$dir"
  result=$(build_and_run "$test" rtl "$WORK/base/build" "$dir/run.log")
  echo "$result" > "$dir/result"
  echo "$result"
}

run_one() {
  local id=$1 row unit file line kind old new test dir result
  row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$TABLE")
  [ -n "$row" ] || { echo "$id UNKNOWN"; return; }
  IFS=$'\t' read -r _ unit file line kind old new test <<< "$row"
  dir=$WORK/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"

  local copy=$dir/${file} base=PASS one
  for one in ${test//,/ }; do
    [ "$(baseline "$one")" = PASS ] || base=FAIL
  done
  if [ "$(sed -n "${line}p" "$copy")" != "$old" ]; then
    result=GONE
  elif [ $base != PASS ]; then
    result=BASEFAIL
  else
    NEW="$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' "$copy" > "$copy.tmp" &&
      mv "$copy.tmp" "$copy"
    # a mutant that is not legal verilog (slang elaboration of the whole design) does not build
    if ! slang -q --std 1364-2005 -I"$dir/rtl" --top lh_top \
      $(sed "s|^rtl/|$dir/rtl/|" rtl/lh_top.f) > "$dir/slang.log" 2>&1; then
      result=NOBUILD
    else
      case $(run_tests "$test" "$dir/rtl" "$dir/build" "$dir") in
      PASS) result=SURVIVED ;;
      FAIL) result=KILLED ;;
      TIMEOUT) result=TIMEOUT ;;
      NOBUILD) result=NOBUILD ;;
      *) result=NOTEST ;;
      esac
    fi
  fi
  echo "$result" > "$dir/result"

  # the row keeps its logs and rtl copy, its build of up to 1 GB goes
  rm -rf "$dir/build"
  printf '%s %s %s %s:%s %s\n' "$id" "$result" "$kind" "$file" "$line" "$test"
}

# a row's mutant against the rtl: eqy in the full and the reduced build, or a miter with the
# row's own environment assumptions (dv/mutants/equiv/ID.sv) proved by sby, in the build that
# MUTANT_PROVE_DEFINES selects (-DLH_REDUCED)
cmd_prove() {
  local id=$1 row file line old new dir top build defs files result=EQUIVALENT
  row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$TABLE")
  [ -n "$row" ] || die "no row $id"
  IFS=$'\t' read -r _ _ file line _ old new _ <<< "$row"
  dir=$PWD/$WORK/prove/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  if [ "$(sed -n "${line}p" "$dir/$file")" != "$old" ]; then
    echo "$id GONE"
    return 1
  fi
  NEW="$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' "$dir/$file" > "$dir/$file.tmp" &&
    mv "$dir/$file.tmp" "$dir/$file"
  top=$(basename "$file" .v)

  if [ -f "dv/mutants/equiv/$id.sv" ]; then
    sed "s/^module $top\b/module ${top}_mutant/" "$dir/$file" > "$dir/${top}_mutant.v"
    # a bounded miter brings its own options and engines in ID.sby
    if [ -f "dv/mutants/equiv/$id.sby" ]; then
      cat "dv/mutants/equiv/$id.sby" > "$dir/$id.sby"
    else
      printf '[options]\nmode prove\n\n[engines]\nabc pdr\n' > "$dir/$id.sby"
    fi
    cat >> "$dir/$id.sby" << EOF

[script]
read_slang -I. ${MUTANT_PROVE_DEFINES:-} --top ${id}_miter $id.sv $top.v ${top}_mutant.v
prep -top ${id}_miter

[files]
$PWD/dv/mutants/equiv/$id.sv
$PWD/$file
$dir/${top}_mutant.v
$PWD/rtl/lh_defs.vh
EOF
    if sby -f -d "$dir/sby" "$dir/$id.sby" > "$dir/sby.log" 2>&1 && grep -q "DONE (PASS, rc=0)" "$dir/sby.log"; then
      echo "$id miter equivalent"
    else
      echo "$id miter not proved, see $dir/sby.log"
      result=NOTPROVED
    fi
  else
    files=$(grep -v '^#' rtl/lh_top.f | tr '\n' ' ')
    for build in full reduced; do
      defs=
      [ $build = full ] || defs=-DLH_REDUCED
      cat > "$dir/$build.eqy" << EOF
[gold]
read_slang -I$PWD/rtl $defs --top $top ${files//rtl\//$PWD/rtl/}
prep -top $top

[gate]
read_slang -I$dir/rtl $defs --top $top ${files//rtl\//$dir/rtl/}
prep -top $top

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices
EOF
      # only a finished run that proves every partition counts
      if eqy -f -j 2 -d "$dir/$build" "$dir/$build.eqy" > "$dir/$build.log" 2>&1 &&
        grep -q "Successfully proved designs equivalent" "$dir/$build.log"; then
        echo "$id $build equivalent"
      else
        echo "$id $build not proved, see $dir/$build.log"
        result=NOTPROVED
      fi
    done
  fi
  echo "$result" > "$dir/result"
  echo "$id $result"
  [ $result = EQUIVALENT ]
}

cmd_run() {
  local ids=("$@")
  [ -f "$TABLE" ] || die "no $TABLE"
  if [ ${#ids[@]} -eq 0 ]; then
    mapfile -t ids < <(tail -n +2 "$TABLE" | cut -f1)
  fi
  [ ${#ids[@]} -gt 0 ] || { echo "no rows"; return 0; }
  rm -rf "$WORK/base"

  # Every binary that two or more rows build is first built once from the unmutated rtl, so
  # that each row finds the objects of unchanged rtl in the cache. A row's own build is no seed
  # for the others, because a mutation often changes the generated headers, which every object
  # includes. These builds need no baseline, so under make ci they run while make test does.
  local test tests bin id leaders=() rest=() shared=()
  local -A lead followers
  for id in "${ids[@]}"; do
    test=$(awk -F'\t' -v id="$id" '$1 == id { print $8 }' "$TABLE" | cut -d, -f1)
    bin=$(test_command "$test" rtl "$WORK/base/build" | awk '{ print $2 }')
    if [ -n "${lead[$bin]:-}" ]; then
      rest+=("$id")
      followers[$bin]=$((followers[$bin] + 1))
    else
      lead[$bin]=$id
      followers[$bin]=0
    fi
  done
  for bin in "${!lead[@]}"; do
    [ "${followers[$bin]}" -eq 0 ] || shared+=("$bin")
  done
  printf '%s\n' "${shared[@]}" | xargs -r -P "$JOBS" -I{} "$0" warm {}

  # baselines before the rows, so parallel rows never build the same one
  tests=$(for id in "${ids[@]}"; do awk -F'\t' -v id="$id" '$1 == id { print $8 }' "$TABLE"; done |
    tr ',' '\n' | sort -u)
  for test in $tests; do
    echo "baseline $test $(baseline "$test")"
  done

  # the rows of the largest binaries start first
  mapfile -t leaders < <(for bin in "${!lead[@]}"; do printf '%d\t%s\n' "${followers[$bin]}" "${lead[$bin]}"; done |
    sort -k1,1nr -k2,2 | cut -f2)
  printf '%s\n' "${leaders[@]}" "${rest[@]}" | xargs -P "$JOBS" -I{} "$0" one {}
}

# the row's line still holds its old text
line_present() {
  local row file line old
  row=$(awk -F'\t' -v id="$1" 'NR > 1 && $1 == id' "$TABLE")
  IFS=$'\t' read -r _ _ file line _ old _ _ <<< "$row"
  [ -n "$row" ] && [ "$(sed -n "${line}p" "$file" 2>/dev/null)" = "$old" ]
}

cmd_ci() {
  [ -f "$UNITS" ] || die "no $UNITS"
  [ -f "$RETIRED" ] || die "no $RETIRED"
  local ids skipped id result bad=0

  # waived and retired rows are proved equivalent, so only their lines are checked and they do not run
  mapfile -t skipped < <(awk -F'\t' 'FNR > 1 { print $1 }' "$WAIVERS" "$RETIRED" | sort -u)
  for id in "${skipped[@]}"; do
    if line_present "$id"; then
      echo "not run: $id, $(awk -F'\t' -v id="$id" '$1 == id { print (NF == 3) ? "retired, replaced by " $2 : "waived" }' \
        "$WAIVERS" "$RETIRED" | head -1)"
    else
      echo "note: $id GONE, the row leaves the table"
    fi
  done

  mapfile -t ids < <(awk -F'\t' 'FILENAME == ARGV[1] { if (FNR > 1) skip[$1] = 1; next }
    FILENAME == ARGV[2] { if ($0 !~ /^#/ && NF) units[$1] = 1; next }
    FNR > 1 && ($2 in units) && !($1 in skip) { print $1 }' <(printf '%s\n' id "${skipped[@]}") "$UNITS" "$TABLE")
  cmd_run "${ids[@]}"
  for id in "${ids[@]}"; do
    result=$(cat "$WORK/$id/result" 2>/dev/null || echo MISSING)
    case $result in
      KILLED) ;;
      GONE | NOBUILD) echo "note: $id $result, the row leaves the table" ;;
      SURVIVED)
        echo "survivor: $id"
        bad=1
        ;;
      *)
        echo "error: $id $result"
        bad=1
        ;;
    esac
  done
  [ $bad -eq 0 ]
}

case ${1:-} in
  draw)
    [ $# -ge 3 ] || die "usage: draw UNIT COUNT [TEST]"
    cmd_draw "$2" "$3" "${4:-}"
    ;;
  run)
    shift
    cmd_run "$@"
    ;;
  one)
    run_one "$2"
    ;;
  warm)
    mkdir -p "$WORK/base"
    build_binary "$2" rtl "$WORK/base/build" "$WORK/base/$(basename "$(dirname "$2")").warm.log" || echo "mutants: no unmutated build of $2" >&2
    ;;
  prove)
    [ $# -eq 2 ] || die "usage: prove ID"
    cmd_prove "$2"
    ;;
  ci) cmd_ci ;;
  *) die "usage: $0 draw UNIT COUNT [TEST] | run [ID...] | prove ID | ci" ;;
esac
