#!/usr/bin/env bash
# Mutant campaign: deliberate one-line faults in copies of the RTL, each run against the test
# named for it in dv/mutants/mutants.tsv. The product files are never changed.
#   vg_mutants.sh lines       the RTL's logic lines of every unit (file:line:text), the list
#                             the table's lines were drawn from (its header has the command)
#   vg_mutants.sh run [ID..]  every mutant of the table (or the ones named)
# Per mutant: the tree is copied to $MUT_OUT/<id>/tree, the old text is replaced by the new
# text on the table's line (found elsewhere in the file if it moved, once only), the named
# test is built and run there (make COVERAGE=1 test-<test>). Killed: the test fails (a
# check, an assertion or the cycle watchdog). Survived: it passes. Not run: the old text is
# not found exactly once, the build fails or the wall-clock limit hits; a not-run mutant is
# broken and fails the campaign, as does a survivor without a waiver and any missing tool.
# The table of results gives each mutant's CPU seconds (copy, build and run).
# Environment: JOBS (Verilator jobs, 2), MUT_PAR (mutants at once, 1), MUT_TIMEOUT (seconds
# per mutant, 3600), MUT_OUT (build/mutants), MUT_SET (all, or unit: only the mutants whose
# test is a unit bench), MUT_TABLE (another table, for trials), MUT_KEEP=1 keeps the copies.
set -uo pipefail
cd "$(dirname "$0")/../.."
# The copies compile through the tree's own compiler cache (see the Makefile) and build
# as `make COVERAGE=1 test` does (the same flags, compilation units and build directory
# depth), so that what a mutant leaves unchanged is not compiled again: after the suite a
# copy compiles only the units that its fault changes.
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
table=${MUT_TABLE:-dv/mutants/mutants.tsv}
out=${MUT_OUT:-build/mutants}
jobs=${JOBS:-2}
par=${MUT_PAR:-1}
limit=${MUT_TIMEOUT:-3600}
set_sel=${MUT_SET:-all}

# Logic lines: statements and conditions of every unit's modules; comments, declarations,
# port lists, instance connections, reset branches and elaboration checks are skipped.
logic_lines() {
  find rtl -name '*.v' -not -path 'rtl/common/*' | sort | xargs awk '
    FNR == 1 { inport = 0; inrst = 0 }
    {
      t = $0; sub(/\/\/.*/, "", t); gsub(/^[ \t]+|[ \t]+$/, "", t)
      if (t == "") next
      if (t ~ /^module /) { inport = 1; next }
      if (inport) { if (t ~ /\);$/) inport = 0; next }
      if (t ~ /^if \(!rst[a-z_]*\)/) { inrst = 1; next }
      if (inrst) { if (t ~ /^end/) inrst = 0; next }
      if (t ~ /begin *: *g_/) next
      if (t ~ /^(input|output|inout|wire|reg|localparam|parameter|integer|genvar|`|\$|end|begin|else|generate|endgenerate|always|initial|endmodule|default:? *(begin)?$|\.|\)|#\(|function|endfunction|case|casez|for *\()/) {
        if (!(t ~ /^else if/ || t ~ /^(case|casez) *\(/)) next
      }
      if (t ~ /^vg_[a-z0-9_]+( |$)/) next
      if (t ~ /\$display|\$finish/) next
      if (t ~ /^[a-z_0-9]+ *\($/) next
      if (t ~ /<=|=|if *\(|case *\(|\?/) print FILENAME ":" FNR ":" t
    }'
}

# apply FILE LINE OLD NEW: replaces OLD by NEW on LINE (or on the one other line holding OLD).
apply() {
  local f=$1 n=$2 old=$3 new=$4 i hit=0 at=0
  local -a txt
  [ -f "$f" ] || { echo "no file $f"; return 1; }
  mapfile -t txt < "$f"
  if [[ ${txt[n - 1]-} == *"$old"* ]]; then
    at=$n
  else
    for i in "${!txt[@]}"; do
      [[ ${txt[i]} == *"$old"* ]] && { hit=$((hit + 1)); at=$((i + 1)); }
    done
    [ $hit -eq 1 ] || { echo "old text found on $hit lines of $f, not on line $n"; return 1; }
    echo "old text moved to line $at"
  fi
  txt[at - 1]=${txt[at - 1]/"$old"/"$new"}
  printf '%s\n' "${txt[@]}" > "$f"
}

# run_one ID FILE LINE KIND TEST OLD NEW WAIVER: writes $out/<id>/status (one word) and log.
run_one() {
  local id=$1 f=$2 n=$3 test=$5 old=$6 new=$7 d rc res
  d=$out/$id
  rm -rf "$d" && mkdir -p "$d/tree"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$d/tree"
  if ! apply "$d/tree/$f" "$n" "$old" "$new" > "$d/apply.log" 2>&1; then
    echo broken > "$d/status"; return
  fi
  diff -u "$f" "$d/tree/$f" > "$d/diff" 2>&1
  (cd "$d/tree" && timeout "$limit" make --no-print-directory JOBS="$jobs" COVERAGE=1 \
    BUILD=build/cov "test-$test") > "$d/make.log" 2>&1
  rc=$?
  res=$(cat "$d/tree/build/cov/results/$test" 2>/dev/null || true)
  cp "$d/tree/build/cov/logs/$test.log" "$d/test.log" 2>/dev/null || true
  if [ $rc -eq 124 ]; then echo timeout > "$d/status"
  elif [ $rc -ne 0 ] || [ -z "$res" ]; then echo broken > "$d/status"
  elif [ "$res" = "PASS $test" ]; then echo survived > "$d/status"
  else echo killed > "$d/status"; fi
  # the first report of a check in the test's log, for the table of results
  grep -m1 -E 'ERROR|FAIL|%Error|%Fatal|Assertion failed' "$d/test.log" 2>/dev/null |
    cut -c1-160 > "$d/reason" || true
  [ "${MUT_KEEP:-0}" = 1 ] || rm -rf "$d/tree"
  # CPU seconds (user + system) of the copy, the build and the run, for the table
  times > "$d/times"
  awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, a, /[ms]/); s += a[1] * 60 + a[2] } }
    END { printf "%.0f\n", s }' "$d/times" > "$d/cpu"
}

case ${1:-run} in
  lines) logic_lines; exit 0 ;;
  run) shift || true ;;
  *) echo "usage: $0 lines | run [ID...]"; exit 2 ;;
esac

for t in make verilator awk tar timeout diff g++; do
  command -v "$t" > /dev/null || { echo "missing tool: $t"; exit 1; }
done
[ -f "$table" ] || { echo "missing table $table"; exit 1; }
mkdir -p "$out"
declare -A want=()
for id in "$@"; do want[$id]=1; done
ids=()
t0=$(date +%s)
# Run order: the first mutant of each test build (the build directory that make names for
# the test) first, then the others, so that a copy whose build an earlier mutant of the
# same bench has compiled takes every unchanged compilation unit from the cache.
declare -A key_of=() seeded=()
seeds=() rest=()
while IFS=$'\t' read -r id f n kind test old new waiver; do
  [[ -z $id || $id == \#* ]] && continue
  [ $# -eq 0 ] || [ -n "${want[$id]-}" ] || continue
  [ "$set_sel" != unit ] || [[ $test != top_* ]] || continue
  if grep -qx "$test" <(sed 's/#.*//; s/[[:space:]]*$//' dv/tests/known_failures.txt); then
    echo "$id: test $test is a known failure"; exit 1
  fi
  ids+=("$id")
  if [ -z "${key_of[$test]-}" ]; then
    key_of[$test]=$(make --no-print-directory -n BUILD="$out/.nobuild" "test-$test" \
      2> /dev/null | grep -o -m1 -- '--Mdir [^ ]*' | head -n 1)
    [ -n "${key_of[$test]}" ] || key_of[$test]=$test
  fi
  k=${key_of[$test]}
  row=$(printf '%s\t' "$id" "$f" "$n" "$kind" "$test" "$old" "$new" "$waiver")
  if [ -z "${seeded[$k]-}" ]; then seeded[$k]=1; seeds+=("$row"); else rest+=("$row"); fi
done < "$table"
for row in "${seeds[@]}" "${rest[@]}"; do
  IFS=$'\t' read -r id f n kind test old new waiver <<< "$row"
  while [ "$(jobs -rp | wc -l)" -ge "$par" ]; do wait -n; done
  echo "$id: $f:$n against $test"
  run_one "$id" "$f" "$n" "$kind" "$test" "$old" "$new" "$waiver" < /dev/null &
done
wait

# A survivor listed in the known-failures file as mutant_<id> (with its reason there and in
# the README's known issues) is reported and does not fail the campaign, as a listed
# failing test does not fail the suite.
known_list=$(sed 's/#.*//; s/[[:space:]]*$//' dv/tests/known_failures.txt)
killed=0; survived=0; waived=0; broken=0; known=0; cpu=0
while IFS=$'\t' read -r id f n kind test old new waiver; do
  [[ -z $id || $id == \#* ]] && continue
  [[ " ${ids[*]} " == *" $id "* ]] || continue
  st=$(cat "$out/$id/status" 2>/dev/null || echo broken)
  case $st in
    killed) killed=$((killed + 1)) ;;
    survived)
      if [ "$waiver" != "-" ]; then waived=$((waived + 1)); st="survived (waived)"
      elif grep -qx "mutant_$id" <<< "$known_list"; then
        known=$((known + 1)); st="survived (known)"
      else survived=$((survived + 1)); fi ;;
    *) broken=$((broken + 1)); st="not run ($st)" ;;
  esac
  c=$(cat "$out/$id/cpu" 2>/dev/null || echo 0)
  cpu=$((cpu + c))
  printf '%-4s %-8s %-18s %-26s %5s s %s\n' "$id" "$kind" "$st" "$test" "$c" \
    "$(cut -c1-80 "$out/$id/reason" 2>/dev/null)"
done < "$table"
echo "mutants: ${#ids[@]}, killed $killed, survived $survived, waived $waived," \
  "known survivors $known, not run $broken; $(($(date +%s) - t0)) s, $cpu CPU s"
[ $survived -eq 0 ] && [ $broken -eq 0 ]
