#!/usr/bin/env bash
# One row of the mutation table, or base_TEST for an unchanged copy, built and
# run against its unit test. Writes ID TEST RESULT DETAIL to BUILD/ID/result.
# Needs MUT_BUILD (with snapshot/ in it), MUT_VFLAGS, MUT_MAKEFLAGS,
# MUT_RUN_FLAGS, the two time-outs, PY and the UNIT_ARGS_<test> of the Makefile.
set -u
id=$1
table=${MUT_TABLE:-dv/mutants/mutants.tsv}
work=$MUT_BUILD/$id
rm -rf "$work"
mkdir -p "$work/run"
cp -rp "$MUT_BUILD/snapshot/rtl" "$MUT_BUILD/snapshot/dv" "$work/"

finish() {
  echo "$id $test $1 ${2:-}" > "$work/result"
  # The unchanged builds are kept for the mutants of their test
  [ -n "${MUT_KEEP:-}" ] || [ "$id" = "base_$test" ] || rm -rf "$work/obj"
  exit 0
}

# The fault goes on the row's line, or on the nearest line with the same text
test=${id#base_}
if [ "$test" = "$id" ]; then
  IFS=$'\t' read -r _ file line test _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "${test:-}" ] || { test=none; finish gone "no row $id"; }
  OLD=$old NEW=$new awk '
    NR == FNR { if ($0 == ENVIRON["OLD"] && (best == "" || (NR - want)^2 < (best - want)^2)) best = NR; next }
    FNR == best { print ENVIRON["NEW"]; next }
    { print }
    END { if (best == "") exit 3 }
  ' want="$line" "$work/$file" "$work/$file" > "$work/mutated" || finish gone "line not found"
  mv "$work/mutated" "$work/$file"
fi

cd "$work" || finish crash "no work folder"
# shellcheck disable=SC2086
timeout "$MUT_BUILD_TIMEOUT" verilator $MUT_VFLAGS -f "dv/unit/$test/files.f" \
  --top-module "tb_$test" -Mdir obj -o "tb_$test" > build.log 2>&1
status=$?

# A generated file with the same text as in the unchanged build takes that
# file's date, and the unchanged build's objects are copied in, so make
# compiles only the files the fault changed. Any changed header rebuilds all,
# because the precompiled header does not track the headers it holds.
base=$MUT_BUILD/base_$test/obj
same_headers=1
for header in obj/*.h; do
  cmp -s "$header" "$base/${header#obj/}" || same_headers=
done
if [ $status -eq 0 ] && [ "$id" != "base_$test" ] && [ -d "$base" ] && [ -n "$same_headers" ]; then
  for generated in obj/*; do
    name=${generated#obj/}
    if [ -f "$base/$name" ] && cmp -s "$generated" "$base/$name"; then
      touch -r "$base/$name" "$generated"
    fi
  done
  for built in "$base"/*.o "$base"/*.d "$base"/*.gch; do
    [ -e "$built" ] && cp -p "$built" obj/
  done
fi
if [ $status -eq 0 ]; then
  # shellcheck disable=SC2086
  timeout "$MUT_BUILD_TIMEOUT" make -C obj -f "Vtb_$test.mk" $MUT_MAKEFLAGS >> build.log 2>&1
  status=$?
fi
case $status in
  0) ;;
  124) finish timeout "build not done in $MUT_BUILD_TIMEOUT s" ;;
  *) finish no-build "build failed" ;;
esac

# A mutant run stops at the first failure its test prints, so only a mutant
# that survives runs the whole test. The unit benches print these lines only
# beside a count that fails the test. The output is line-buffered so that a
# failure is seen while the bench still runs.
FIRST_FAILURE='^(ERROR|MISMATCH |CHK MISMATCH |RPAR MISMATCH |MISS |UNFLAGGED )'

args=UNIT_ARGS_$test
cd run || finish crash "no run folder"
# shellcheck disable=SC2086
PY=$PY ROOT=$work timeout "$MUT_RUN_TIMEOUT" stdbuf -oL "../obj/tb_$test" $MUT_RUN_FLAGS "+root=$work" \
  "+build=$work/run" ${!args:-} > run.log 2>&1 &
pid=$!
stopped=
while kill -0 "$pid" 2> /dev/null; do
  if grep -qE "$FIRST_FAILURE" run.log; then
    stopped=$(grep -m1 -E "$FIRST_FAILURE" run.log | cut -c1-120)
    kill "$pid" 2> /dev/null
    break
  fi
  sleep 1
done
wait "$pid"
status=$?
[ -n "$stopped" ] && finish killed "stopped at: $stopped"
[ $status -eq 124 ] && finish timeout "no verdict in $MUT_RUN_TIMEOUT s"

# A failed check, the watchdog or a failed assertion kills. A pass needs the
# last verdict line and a clean exit, anything else is a crash.
error=$(grep -m1 -E '%(Error|Fatal)' run.log | cut -c1-120)
if grep -qE '^\s*TEST FAILED\s*$' run.log; then
  finish killed "TEST FAILED"
elif grep -E '%(Error|Fatal)' run.log | grep -qE 'Assertion failed|\$fatal|\$error'; then
  finish killed "$(grep -E '%(Error|Fatal)' run.log | grep -m1 -E 'Assertion failed|\$fatal|\$error' | cut -c1-120)"
elif [ "$(grep -E '^\s*TEST (PASSED|FAILED)\s*$' run.log | tail -1 | tr -d ' ')" = TESTPASSED ] &&
  [ $status -eq 0 ]; then
  finish survived "TEST PASSED"
elif [ -n "$error" ]; then
  finish killed "$error"
fi
finish crash "exit $status without a verdict"
