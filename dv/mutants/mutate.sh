#!/usr/bin/env bash
# Mutation campaign on copies of the tree, run by make mutants
# Usage: dv/mutants/mutate.sh [--record] [ID...]
set -euo pipefail
cd "$(dirname "$0")/../.."
root=$PWD

table=${MUT_TABLE:-dv/mutants/mutants.tsv}
build=${MUT_BUILD:?run through make mutants}
jobs=${MUT_JOBS:-$(nproc)}
max_waivers=2
record=
if [ "${1:-}" = --record ]; then
  record=1
  shift
fi

# Rows that build, or the ones asked for
rows() { awk -F'\t' '!/^#/ && $1 != "id" && $8 != "no-build"' "$table"; }
if [ $# -gt 0 ]; then
  ids=("$@")
else
  # The cell tests run longest, so their rows start first and do not trail
  mapfile -t ids < <(rows | awk -F'\t' '{ print ($4 ~ /^cell_/ ? 0 : 1) "\t" $1 }' |
    sort -s -t$'\t' -k1,1n | cut -f2)
fi
field() { rows | awk -F'\t' -v id="$1" -v col="$2" '$1 == id { print $col }'; }
tests=$(for id in "${ids[@]}"; do field "$id" 4; done | sort -u)

# One snapshot for every job, so that an edit during the run cannot give the
# unchanged copy and a mutant different sources
rm -rf "$build"
mkdir -p "$build/snapshot"
cp -r rtl dv "$build/snapshot/"
find "$build/snapshot" -name __pycache__ -prune -exec rm -rf {} +
export MUT_BUILD=$build MUT_TABLE=$table

# Every test in use also runs on an unchanged copy, which must pass for a
# kill to mean anything. Its build is done first, as the mutants reuse it.
run() { xargs -P "$jobs" -I{} sh -c 'dv/mutants/mutant.sh {} && cat "$MUT_BUILD/{}/result"'; }
for t in $tests; do echo "base_$t"; done | run
printf '%s\n' "${ids[@]}" | run

failures=()
for t in $tests; do
  read -r _ _ result detail < "$build/base_$t/result"
  [ "$result" = survived ] || failures+=("unit-$t fails on the unchanged copy ($detail)")
done

killed=0
survived=0
for id in "${ids[@]}"; do
  read -r _ _ result detail < "$build/$id/result"
  status=$(field "$id" 8)
  case $result in
    killed) killed=$((killed + 1)) ;;
    survived | timeout | crash) survived=$((survived + 1)) ;;
  esac
  if [ "$status" = killed ] && [ "$result" != killed ]; then
    failures+=("$id was killed and is now $result")
  fi
  case $result in
    no-build | gone | timeout | crash) failures+=("$id $result") ;;
  esac
  case $result in
    killed | survived | no-build) echo "$id $result" >> "$build/record" ;;
  esac
done

if [ -n "$record" ] && [ -f "$build/record" ]; then
  awk -F'\t' -v OFS='\t' 'NR == FNR { new[$1] = $2; next }
    !/^#/ && ($1 in new) { $8 = new[$1] } { print }' \
    FS=' ' "$build/record" FS='\t' "$table" > "$build/table"
  cp "$build/table" "$table"
fi

# A waiver that rests on an equivalence proof is proved again, between the
# snapshot and the mutant's own copy. Only the waivers without a proof count
# against the limit.
waivers=0
proved=0
for id in $(rows | awk -F'\t' '$8 == "survived" && $9 != "" { print $1 }'); do
  if [ -f "dv/mutants/$id.eqy" ]; then
    proved=$((proved + 1))
  else
    waivers=$((waivers + 1))
  fi
done
for id in "${ids[@]}"; do
  script=dv/mutants/$id.eqy
  [ -f "$script" ] && [ "$(field "$id" 8)" = survived ] && [ -n "$(field "$id" 9)" ] || continue
  read -r _ _ result detail < "$build/$id/result"
  if [ "$result" = gone ]; then
    failures+=("$id waiver not proved, $detail")
    continue
  fi
  proof=$build/eqy_$id
  mkdir -p "$proof"
  cp -r "$build/snapshot/rtl" "$proof/gold"
  cp -r "$build/$id/rtl" "$proof/gate"
  if (cd "$proof" && timeout 3600 eqy -f -d eqy "$root/$script" > eqy.log 2>&1) &&
    grep -q 'DONE (PASS' "$proof/eqy.log"; then
    echo "$id waived, eqy proves it equivalent"
  else
    echo "$id waived, eqy does not prove it equivalent"
    failures+=("$id waiver not proved")
  fi
done
[ "$waivers" -le "$max_waivers" ] || failures+=("$waivers waivers, at most $max_waivers are allowed")
[ "$survived" -le $((waivers + proved)) ] ||
  failures+=("$survived survived with $waivers waived and $proved proved equivalent")

for line in "${failures[@]}"; do echo "mutants: $line"; done
echo "mutants: $killed killed, $survived survived"
[ ${#failures[@]} -eq 0 ]
