#!/usr/bin/env bash
# usage, from the repository root: dv/mutants/run.sh [ID...]
set -uo pipefail
here=$(dirname "$0")
table=$here/mutants.tsv
out=${BUILD:-build}/mutants
jobs=${MUTANT_JOBS:-1}
limit=${MUTANT_TIMEOUT:-3600}

# The target column holds one or more runs separated by ';', cheapest first.
# A run is a make goal followed by make variables that narrow it, for example
# one build of a bench that has several. Copies and baselines are built
# without coverage, which would only slow them down.
mflags=(--no-print-directory SIM_COVERAGE=0)

# Runs of a target column, one a line
split_runs() {
  tr ';' '\n' | sed 's/^ *//; s/ *$//' | grep .
}

# $1 folder to run in, $2 BUILD there, $3 log prefix, rest: goal and variables
build_and_run() {
  local where=$1 build=$2 log=$3 goal=$4 rc
  shift 4
  (cd "$where" && timeout "$limit" make "${mflags[@]}" BUILD="$build" "build-$goal" "$@") > "$log.build.log" 2>&1
  rc=$?
  case $rc in
    0) ;;
    124) echo TIMEOUT; return ;;
    *) echo BUILD_ERROR; return ;;
  esac
  (cd "$where" && timeout "$limit" make "${mflags[@]}" BUILD="$build" "$goal" "$@") > "$log.test.log" 2>&1
  case $? in
    0) echo SURVIVED ;;
    124) echo TIMEOUT ;;
    *) echo KILLED ;;
  esac
}

# One baseline run on the unchanged tree. It must pass, or a failure would
# count as a kill.
run_base() {
  local run=$1 name status
  name=$(tr ' =' '_-' <<< "$run")
  rm -rf "$out/base/$name" && mkdir -p "$out/base/$name"
  # shellcheck disable=SC2086
  status=$(build_and_run . "$out/base/$name/build" "$out/base/$name/run" $run)
  [ "$status" = SURVIVED ] && status=PASS || status=BASELINE_$status
  printf 'base\t%s\t%s\n' "$status" "$run"
}

# One copy with the row applied, run against each of its runs until one kills.
run_one() {
  local id=$1 file line old new target dir status run last= i=0
  IFS=$'\t' read -r _ file line old new target < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "${target:-}" ] || { printf '%s\tNO_ROW\n' "$id"; return; }
  dir=$out/$id
  rm -rf "$dir" && mkdir -p "$dir"
  for part in rtl dv sw Makefile; do
    [ -e "$part" ] && cp -RL "$part" "$dir/"
  done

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

  status=SURVIVED
  while IFS= read -r run; do
    i=$((i + 1))
    last=$run
    # shellcheck disable=SC2086
    status=$(build_and_run "$dir" build "$dir/run$i" $run)
    [ "$status" = SURVIVED ] || break
  done < <(split_runs <<< "$target")
  printf '%s\t%s\t%s\t%s\n' "$id" "$status" "$last" "$file:$line"
}

case "${1:-}" in
  --one) run_one "$2"; exit 0 ;;
  --base) run_base "$2"; exit 0 ;;
esac

ids=("$@")
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(awk -F'\t' '/^m[0-9]/ { print $1 }' "$table")
[ ${#ids[@]} -gt 0 ] || { echo "run.sh: no mutant in $table" >&2; exit 1; }
mkdir -p "$out"

# Every run named by the chosen rows must pass on the unchanged tree.
runs=$(awk -F'\t' 'NR == FNR { want[$1] = 1; next } want[$1] { print $6 }' \
  <(printf '%s\n' "${ids[@]}") "$table" | split_runs | sort -u)
[ -n "$runs" ] || { echo "run.sh: no row for ${ids[*]}" >&2; exit 1; }
printf '%s\n' "$runs" | xargs -P "$jobs" -I % "$0" --base % | tee "$out/baseline.tsv"
if [ "$(grep -c $'^base\tPASS\t' "$out/baseline.tsv")" -ne "$(printf '%s\n' "$runs" | wc -l)" ]; then
  echo "run.sh: a run fails without a mutant" >&2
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
