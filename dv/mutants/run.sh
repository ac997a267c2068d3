#!/usr/bin/env bash
# usage, from the repository root: dv/mutants/run.sh [ID...]
set -uo pipefail
here=$(dirname "$0")
table=$here/mutants.tsv
out=${BUILD:-build}/mutants
jobs=${MUTANT_JOBS:-1}
limit=${MUTANT_TIMEOUT:-3600}

# One copy, built then tested. A baseline row has no change and must pass.
run_one() {
  local id=$1 file line old new target dir rc status
  if [[ $id == base:* ]]; then
    target=${id#base:} dir=$out/base-$target file=
  else
    IFS=$'\t' read -r _ file line old new target < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
    [ -n "${target:-}" ] || { printf '%s\tNO_ROW\n' "$id"; return; }
    dir=$out/$id
  fi
  rm -rf "$dir" && mkdir -p "$dir/build"
  for part in rtl dv sw Makefile; do
    [ -e "$part" ] && cp -RL "$part" "$dir/"
  done

  if [ -n "$file" ]; then
    if ! LINE=$line OLD=$old NEW=$new awk '
      NR == ENVIRON["LINE"] {
        p = index($0, ENVIRON["OLD"])
        if (p) { $0 = substr($0, 1, p - 1) ENVIRON["NEW"] substr($0, p + length(ENVIRON["OLD"])); done = 1 }
      }
      { print }
      END { exit !done }' "$file" > "$dir/$file"; then
      printf '%s\tNOT_APPLIED\t%s\t%s:%s\n' "$id" "$target" "$file" "$line"
      return
    fi
  fi

  (cd "$dir" && timeout "$limit" make --no-print-directory "build-$target") > "$dir/build.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ]; then
    (cd "$dir" && timeout "$limit" make --no-print-directory "$target") > "$dir/test.log" 2>&1
    rc=$?
    case $rc in
      0) status=SURVIVED ;;
      124) status=TIMEOUT ;;
      *) status=KILLED ;;
    esac
  elif [ $rc -eq 124 ]; then
    status=TIMEOUT
  else
    status=BUILD_ERROR
  fi
  [[ $id == base:* ]] && { [ $status = SURVIVED ] && status=PASS || status=BASELINE_$status; }
  printf '%s\t%s\t%s\t%s\n' "$id" "$status" "$target" "${file:+$file:$line}"
}

if [ "${1:-}" = --one ]; then
  run_one "$2"
  exit 0
fi

ids=("$@")
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(awk -F'\t' '/^m[0-9]/ { print $1 }' "$table")
[ ${#ids[@]} -gt 0 ] || { echo "run.sh: no mutant in $table" >&2; exit 1; }
mkdir -p "$out"

# Every target must pass on an unchanged copy, or a failure would count as a kill.
targets=$(awk -F'\t' 'NR == FNR { want[$1] = 1; next } want[$1] { print $6 }' \
  <(printf '%s\n' "${ids[@]}") "$table" | sort -u)
[ -n "$targets" ] || { echo "run.sh: no row for ${ids[*]}" >&2; exit 1; }
printf 'base:%s\n' $targets | xargs -P "$jobs" -n 1 "$0" --one | tee "$out/baseline.tsv"
if grep -qv $'\tPASS\t' "$out/baseline.tsv"; then
  echo "run.sh: a target fails without a mutant" >&2
  exit 1
fi

printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -n 1 "$0" --one | tee "$out/results.tsv"
for status in KILLED SURVIVED BUILD_ERROR TIMEOUT; do
  printf '%s %s, ' "$(grep -c $'\t'$status$'\t' "$out/results.tsv")" "$status"
done
echo "of ${#ids[@]}"
# Every row must be killed. A survivor needs a new test, an eqy proof listed
# in equivalent.tsv (make mutants-equiv), or one of at most two waivers.
waived=$(awk -F'\t' 'NR > 1 { print $1 }' "$here/waived.tsv")
[ "$(printf '%s\n' $waived | grep -c .)" -le 2 ] || { echo "run.sh: more than two waivers" >&2; exit 1; }
accepted="$waived $(awk -F'\t' 'NR > 1 { print $1 }' "$here/equivalent.tsv")"
bad=$(awk -F'\t' -v w=" $(echo $accepted) " '$2 != "KILLED" && !($2 == "SURVIVED" && index(w, " " $1 " "))' "$out/results.tsv")
[ -z "$bad" ] || { printf 'run.sh: not killed:\n%s\n' "$bad" >&2; exit 1; }
