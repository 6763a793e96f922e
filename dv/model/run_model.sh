#!/bin/sh
# usage: run_model.sh <model.m> <build dir> <timeout seconds>
model=$1
build=$2
limit=$3
name=$(basename "$model" .m)

fail() {
  printf '%-14s %12s %14s %10s  FAIL (%s)\n' "$name" - - - "$1"
  exit 1
}

command -v "${RUMUR:-rumur}" >/dev/null 2>&1 || fail "rumur not found, install the apt package rumur"
command -v timeout >/dev/null 2>&1 || fail "timeout not found"
mkdir -p "$build" || fail "cannot create $build"

"${RUMUR:-rumur}" --colour off "$model" -o "$build/$name.c" >"$build/$name.rumur.log" 2>&1 \
  || fail "rumur could not translate the model, see $build/$name.rumur.log"
${CC:-cc} -O2 -mcx16 -pthread -o "$build/$name" "$build/$name.c" >"$build/$name.cc.log" 2>&1 \
  || fail "C compile failed, see $build/$name.cc.log"

start=$(date +%s.%N)
timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1
code=$?
end=$(date +%s.%N)
seconds=$(echo "$start $end" | awk '{ printf "%.1f", $2 - $1 }')

[ $code -eq 124 ] && fail "no result within $limit s"

# the verifier prints a status block, then the explored state count
summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired in [0-9]+s\.$' "$build/$name.log" | tail -n 1)
states=$(echo "$summary" | awk '{ print $1 }')
rules=$(echo "$summary" | awk '{ print $3 }')
[ -n "$states" ] || fail "no state count in $build/$name.log (exit code $code)"

if grep -q 'No error found\.' "$build/$name.log" && [ $code -eq 0 ]; then
  verdict=PASS
elif grep -qE '[0-9]+ error\(s\) found\.' "$build/$name.log"; then
  verdict="FAIL (see $build/$name.log)"
else
  verdict="FAIL (unparsed result, exit code $code)"
fi

printf '%-14s %12s %14s %9ss  %s\n' "$name" "$states" "$rules" "$seconds" "$verdict"
[ "$verdict" = PASS ]
