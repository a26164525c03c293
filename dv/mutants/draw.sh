#!/usr/bin/env bash
set -euo pipefail

usage() {
  cat <<'TEXT'
usage: dv/mutants/draw.sh UNIT COUNT FILE...

Draws COUNT one-line faults for UNIT from the RTL FILEs and appends them to
dv/mutants/mutants.tsv. Half the lines (rounded up) are control lines: if and
case conditions, ?: selects and assignments to valid, ready, enable, grant,
state and similar signals. The rest are other logic lines. Comments, blank
lines, declarations, loop headers and assertions are never drawn, nor are lines
that already have a row. Lines are drawn with shuf from a stream seeded by the
unit name and the table's row count, so a draw is repeatable, and each line
gets the first operator of the fixed list below that applies to it, starting
at a position that rotates with the row id:

  == to !=, != to ==, && to ||, || to &&, + 1'b1 to - 1'b1, - 1'b1 to + 1'b1,
  1'b1 to 1'b0, 1'b0 to 1'b1, '0 to '1, '1 to '0, drop a !, drop a ~,
  < to <=, > to >=, swap the arms of ?:, & to |, | to &, + to -, ^ to |

The catching test of each row comes from dv/mutants/tests.tsv, which maps an
RTL file to a pytest node id (FILE, a tab, NODE). Add the mapping of a new
file there first. New rows are in state "new" with in_ci "no". Commit the
table, then run
  python3 dv/mutants/run.py --unit UNIT --record   (or --id ID, or all rows)
and set in_ci to yes once the unit's own tests pass. A survivor gets a new
test, or its state becomes "waived" with the reason or the equivalence proof
in the note column. A row whose line is gone stays, in state "retired" with
the reason in its note, or moves to the line that now does the same job. A
row that does not build is redrawn.

example: dv/mutants/draw.sh bank 6 rtl/bank/alq_bank.sv rtl/bank/alq_bank_data.sv
TEXT
}

if [[ $# -ge 1 && ($1 == -h || $1 == --help) ]]; then
  usage
  exit 0
fi
if [[ $# -lt 3 ]]; then
  usage >&2
  exit 2
fi

unit=$1
count=$2
shift 2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
tests=$here/tests.tsv
cd "$root"

command -v openssl >/dev/null || { echo "error: openssl is needed for the seeded stream" >&2; exit 1; }
for file in "$@"; do
  [[ -f $file ]] || { echo "error: no file $file" >&2; exit 1; }
  grep -q "^$file	" "$tests" || { echo "error: $file has no test in $tests" >&2; exit 1; }
done

if [[ ! -f $table ]]; then
  {
    echo "# Deliberate test faults. run.py applies each row to a copy of the RTL under build/mutants/, never to the product."
    printf 'id\tunit\tfile\tline\told\tnew\ttest\tstate\tin_ci\tnote\n'
  } > "$table"
fi
rows=$(awk -F'\t' 'NR > 2' "$table" | wc -l)
next_id=$(awk -F'\t' 'NR > 2 && $1 + 0 > max {max = $1 + 0} END {print max + 1}' "$table")

seeded_stream() {
  openssl enc -aes-256-ctr -pass pass:"alq-$unit-$rows-$1" -nosalt -pbkdf2 -in /dev/zero 2>/dev/null
}

# candidate lines: file, line, class, text
candidates=$(awk -v OFS='\t' -v table="$table" '
  BEGIN {
    while ((getline row < table) > 0) {
      split(row, field, "\t")
      taken[field[3] ":" field[4]] = 1
    }
  }
  FNR == 1 { in_block = 0 }
  {
    text = $0
    sub(/^[ \t]+/, "", text)
    sub(/[ \t]+$/, "", text)
    if (text ~ /^\/\*/) in_block = 1
    if (in_block) { if (text ~ /\*\//) in_block = 0; next }
    if (text == "" || text ~ /^\/\//) next
    if (text ~ /^(input|output|inout|logic|wire|reg|parameter|localparam|typedef|module|endmodule|import|genvar|function|endfunction|package|endpackage|bind|int|return|end|begin|else|default:)([ \t;(]|$)/) next
    if (text ~ /(assert|assume|cover|property|\$error|\$fatal|\$display|\$info)/) next
    if (text ~ /^for *\(/) next
    if ((FILENAME ":" FNR) in taken) next
    if (text !~ /(==|!=|&&|\|\||1'"'"'b[01]|'"'"'[01]|!|~| < | > |\?[^?:;()]+:[^?:;()]+;| & | \| | \+ | - | \^ )/) next
    if (text ~ /(^|[^a-z_])(if|case) *\(/ || text ~ /\?/ ||
        text ~ /^(assign +)?[a-z_]*(valid|ready|enable|grant|request|req|push|pop|full|empty|credit|start|state|write|read|bypass|none|allowed|free|victim|go_right|above|older|sync)[a-z_]*(\[[^]]*\])* *(<=|=)/)
      class = "control"
    else
      class = "other"
    print FILENAME, FNR, class, text
  }' "$@")

control_count=$(( (count + 1) / 2 ))
other_count=$(( count / 2 ))
draw_kind() {
  [[ $2 -gt 0 ]] || return 0
  printf '%s\n' "$candidates" | awk -F'\t' -v kind="$1" '$3 == kind' \
    | shuf --random-source=<(seeded_stream "$1") | head -n "$2"
}
control=$(draw_kind control "$control_count")
other=$(draw_kind other "$other_count")
if [[ $(printf '%s\n' "$control" | grep -c .) -lt $control_count || $(printf '%s\n' "$other" | grep -c .) -lt $other_count ]]; then
  echo "error: not enough candidate lines in $* for $count draws" >&2
  exit 1
fi

# apply the first operator that fits, from a rotating start
printf '%s\n%s\n' "$control" "$other" | grep . | awk -F'\t' -v OFS='\t' -v id="$next_id" -v unit="$unit" -v tests="$tests" '
  BEGIN {
    while ((getline row < tests) > 0) {
      split(row, field, "\t")
      test_of[field[1]] = field[2]
    }
    n = split("== != && || +1 -1 b1 b0 z0 z1 not inv lt gt ternary and or plus xor", op, " ")
  }
  function literal(text, from, to,    at) {
    at = index(text, from)
    if (at == 0) return ""
    return substr(text, 1, at - 1) to substr(text, at + length(from))
  }
  function apply(name, text,    at, arms, colon, first, second) {
    if (name == "==") return literal(text, "==", "!=")
    if (name == "!=") return literal(text, "!=", "==")
    if (name == "&&") return literal(text, "&&", "||")
    if (name == "||") return literal(text, "||", "&&")
    if (name == "+1") return literal(text, "+ 1'"'"'b1", "- 1'"'"'b1")
    if (name == "-1") return literal(text, "- 1'"'"'b1", "+ 1'"'"'b1")
    if (name == "b1") return literal(text, "1'"'"'b1", "1'"'"'b0")
    if (name == "b0") return literal(text, "1'"'"'b0", "1'"'"'b1")
    if (name == "z0") return literal(text, "'"'"'0", "'"'"'1")
    if (name == "z1") return literal(text, "'"'"'1", "'"'"'0")
    if (name == "not") {
      if (match(text, /![^=]/) == 0) return ""
      return substr(text, 1, RSTART - 1) substr(text, RSTART + 1)
    }
    if (name == "inv") return literal(text, "~", "")
    if (name == "lt") return literal(text, " < ", " <= ")
    if (name == "gt") return literal(text, " > ", " >= ")
    if (name == "ternary") {
      if (match(text, /\?[^?:;()]+:[^?:;()]+;/) == 0) return ""
      arms = substr(text, RSTART + 1, RLENGTH - 2)
      colon = index(arms, ":")
      first = substr(arms, 1, colon - 1)
      second = substr(arms, colon + 1)
      gsub(/^ +| +$/, "", first)
      gsub(/^ +| +$/, "", second)
      return substr(text, 1, RSTART - 1) "? " second " : " first ";" substr(text, RSTART + RLENGTH)
    }
    if (name == "and") return literal(text, " & ", " | ")
    if (name == "or") return literal(text, " | ", " & ")
    if (name == "plus") return literal(text, " + ", " - ")
    if (name == "xor") return literal(text, " ^ ", " | ")
    return ""
  }
  {
    mutated = ""
    for (k = 0; k < n && mutated == ""; k++) {
      mutated = apply(op[(id + k) % n + 1], $4)
    }
    if (mutated == "" || mutated == $4) {
      print "error: no operator fits " $1 ":" $2 > "/dev/stderr"
      exit 1
    }
    print id, unit, $1, $2, $4, mutated, test_of[$1], "new", "no", ""
    id++
  }' >> "$table"

echo "drew $count rows for $unit into $table"
