#!/usr/bin/env bash
# usage, from the repository root (make mutants calls it):
#   dv/mutants/run.sh --one ID        run one row on a copy, print its result
#   dv/mutants/run.sh --bases [ID...] list the baseline runs of the rows
#   dv/mutants/run.sh --base NAME     run one baseline in BUILD, print its result
#   dv/mutants/run.sh --summary [ID...]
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
# The inner make calls take nothing from the make that called this script.
unset MAKEFLAGS MFLAGS MAKELEVEL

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

# Baseline runs of the rows, one a line, each once
base_runs() {
  awk -F'\t' 'NR == FNR { want[$1] = 1; next } want[$1] { print $6 }' \
    <(printf '%s\n' "$@") "$table" | split_runs | sort -u
}

base_name() {
  tr ' =' '_-' <<< "$1"
}

# One baseline run on the unchanged tree. It must pass, or a failure would
# count as a kill. It runs in BUILD itself, so that a build that make test has
# already made there is reused. The make rules of every simulation depend on
# the simulation flags, so a binary built under other flags is built again.
run_base() {
  local name=$1 run status
  run=$(awk -F'\t' '/^m[0-9]/ { print $6 }' "$table" | split_runs | sort -u |
    while IFS= read -r r; do [ "$(base_name "$r")" = "$name" ] && echo "$r"; done)
  [ -n "$run" ] || { printf 'base\tNO_RUN\t%s\n' "$name"; return; }
  rm -rf "$out/base/$name" && mkdir -p "$out/base/$name"
  # shellcheck disable=SC2086
  status=$(build_and_run . "${BUILD:-build}" "$out/base/$name/run" $run)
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

ids=("${@:2}")
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(awk -F'\t' '/^m[0-9]/ { print $1 }' "$table")
case "${1:-}" in
  --one) run_one "$2"; exit 0 ;;
  --base) run_base "$2"; exit 0 ;;
  --bases)
    base_runs "${ids[@]}" | while IFS= read -r run; do base_name "$run"; done
    exit 0 ;;
  --summary) ;;
  *) echo "usage: $0 --one ID | --bases [ID...] | --base NAME | --summary [ID...]" >&2; exit 1 ;;
esac
[ ${#ids[@]} -gt 0 ] || { echo "run.sh: no mutant in $table" >&2; exit 1; }

# Every run named by the chosen rows must pass on the unchanged tree.
runs=$(base_runs "${ids[@]}")
[ -n "$runs" ] || { echo "run.sh: no row for ${ids[*]}" >&2; exit 1; }
while IFS= read -r run; do
  cat "$out/base/$(base_name "$run").tsv" 2>/dev/null || printf 'base\tNOT_RUN\t%s\n' "$run"
done <<< "$runs" | tee "$out/baseline.tsv"
if [ "$(grep -c $'^base\tPASS\t' "$out/baseline.tsv")" -ne "$(printf '%s\n' "$runs" | wc -l)" ]; then
  echo "run.sh: a run fails without a mutant" >&2
  exit 1
fi

for id in "${ids[@]}"; do
  cat "$out/row/$id.tsv" 2>/dev/null || printf '%s\tNOT_RUN\n' "$id"
done | tee "$out/results.tsv"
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
