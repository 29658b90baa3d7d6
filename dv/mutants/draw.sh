#!/usr/bin/env bash
# Draw mutant lines with shuf and add them to dv/mutants/mutants.tsv.
# Usage: dv/mutants/draw.sh [SEED [COUNT]]
# A later draw needs a new seed and only adds rows. DRAW_CONTROL and
# DRAW_DATAPATH replace a group's file list (empty skips the group),
# DRAW_MATCH keeps only candidate lines whose text matches an extended regex,
# DRAW_SINCE only lines added or changed since a commit, and DRAW_TESTS
# (FILE=TEST ...) gives a file another unit test.
set -euo pipefail
cd "$(dirname "$0")/../.."

seed=${1:-ermine}
count=${2:-15}
py=${PY:-python3}
table=${MUT_TABLE:-dv/mutants/mutants.tsv}

control="rtl/erm_seq.v rtl/erm_chk.v rtl/erm_drain.v rtl/erm_stage_buf.v
  rtl/erm_stage_buf_frame.v rtl/erm_stage_buf_port.v rtl/erm_skid.v
  rtl/erm_apb_regs.v"
datapath="rtl/erm_booth_enc.v rtl/erm_booth_pp.v rtl/erm_csa_32.v
  rtl/erm_csa_tree.v rtl/erm_mul_slice.v rtl/erm_mul_lp.v rtl/erm_unpack_lp.v
  rtl/erm_align_lp.v rtl/erm_add_lp.v rtl/erm_round_lp.v rtl/erm_lzc.v
  rtl/erm_cell_lp.v rtl/erm_bhold.v"

control=${DRAW_CONTROL-$control}
datapath=${DRAW_DATAPATH-$datapath}
match=${DRAW_MATCH:-}
since=${DRAW_SINCE:-}

if [ -f "$table" ] && grep -q "^# Draw with seed $seed:" "$table"; then
  echo "draw: seed $seed was drawn already" >&2
  exit 1
fi

# New side of every hunk of a file since the commit, as FILE:LINE
changed() {
  git diff -U0 "$since" -- "$@" | awk '
    /^\+\+\+ b\// { file = substr($2, 3) }
    /^@@/ {
      split($3, range, ",")
      start = substr(range[1], 2)
      count = (2 in range) ? range[2] : 1
      for (n = start; n < start + count; n++) print file ":" n
    }'
}

matching() {
  local entry keep
  keep=$(mktemp)
  if [ -n "$since" ]; then
    # shellcheck disable=SC2086
    changed $1 > "$keep"
  fi
  while read -r entry; do
    if [ -n "$since" ] && ! grep -qxF "$entry" "$keep"; then
      continue
    fi
    if [ -z "$match" ] || sed -n "${entry##*:}p" "${entry%:*}" | grep -qE "$match"; then
      echo "$entry"
    fi
  done
  rm -f "$keep"
}

draw() {
  [ -n "$1" ] || return 0
  # shellcheck disable=SC2086
  "$py" dv/mutants/operators.py candidates $1 | matching "$1" |
    shuf -n "$count" --random-source=<(yes "$seed")
}

{
  draw "$control"
  draw "$datapath"
} | "$py" dv/mutants/operators.py pick --seed "$seed"
