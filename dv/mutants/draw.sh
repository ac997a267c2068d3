#!/usr/bin/env bash
# usage, from the repository root:
#   [MUTANT_CONTROL=N] dv/mutants/draw.sh COUNT TARGET rtl/FILE...
#   MUTANT_CLASS=control|datapath dv/mutants/draw.sh COUNT TARGET rtl/FILE...
set -euo pipefail
here=$(dirname "$0")
table=$here/mutants.tsv
count=$1 target=$2
shift 2
# Half of a draw is control logic unless MUTANT_CONTROL says how many. The
# table as a whole must end with half of its rows in control logic.
# MUTANT_CLASS draws every row from one class. It may add rows to a file drawn
# before, and never draws a line that already has a row.
case ${MUTANT_CLASS:-} in
  control) control_count=$count ;;
  datapath) control_count=0 ;;
  '') control_count=${MUTANT_CONTROL:-$((count / 2))} ;;
  *) echo "draw.sh: MUTANT_CLASS is control or datapath" >&2; exit 1 ;;
esac
[ "$control_count" -le "$count" ] || { echo "draw.sh: MUTANT_CONTROL exceeds COUNT" >&2; exit 1; }
seed=${MUTANT_SEED:-fujisawa-dpd}:$target
control='(state|fsm|count|cnt|valid|vld|ready|rdy|enable|_en$|_en_|busy|done|start|ptr|pend|timer|req|ack|sel|flip|swap|clear|wr|hit|apply|commit|owner|slot|phase|irq|flush|abort)'

stream() {
  python3 -c 'import random, sys; sys.stdout.buffer.write(random.Random(sys.argv[1]).randbytes(1 << 16))' "$1" 2>/dev/null
}

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs. run.sh applies each row to a copy under build/mutants, never to rtl/."
    printf 'id\tfile\tline\told\tnew\ttarget\n'
  } > "$table"
fi
for file in "$@"; do
  if [ -z "${MUTANT_CLASS:-}" ] && cut -f2 "$table" | grep -qxF "$file"; then
    echo "draw.sh: $file was drawn before" >&2
    exit 1
  fi
done

# Lines are drawn once per class, then one fault per line.
candidates=$(awk -v CONTROL="$control" -f "$here/candidates.awk" "$@" |
  awk -F'\t' 'NR == FNR { if (/^m[0-9]/) drawn[$2 "\t" $3] = 1; next } !(($1 "\t" $2) in drawn)' "$table" -)
id=$(grep -c '^m[0-9]' "$table" || true)
rows=
for class in control datapath; do
  [ $class = control ] && want=$control_count || want=$((count - control_count))
  lines=$(printf '%s\n' "$candidates" | awk -F'\t' -v c=$class '$3 == c { print $1 "\t" $2 }' |
    sort -u | shuf --random-source=<(stream "$seed:$class") -n "$want")
  if [ "$(printf '%s' "$lines" | grep -c .)" -lt "$want" ]; then
    echo "draw.sh: fewer than $want $class lines in $*" >&2
    exit 1
  fi
  while IFS=$'\t' read -r file line; do
    [ -n "$file" ] || continue
    id=$((id + 1))
    rows+=$(printf '%s\n' "$candidates" | awk -F'\t' -v f="$file" -v l="$line" '$1 == f && $2 == l' |
      shuf --random-source=<(stream "$seed:$file:$line") -n 1 |
      awk -F'\t' -v id="$(printf 'm%03d' $id)" -v t="$target" -v OFS='\t' '{ print id, $1, $2, $5, $6, t }')$'\n'
  done <<< "$lines"
done
printf '%s' "$rows" >> "$table"
