#!/usr/bin/env bash
# usage: draw.sh UNIT COUNT TEST FILE...
# appends COUNT rows for UNIT to dv/mutants/mutants.tsv, half on control lines
set -euo pipefail
unit=$1
count=$2
test=$3
shift 3
table=dv/mutants/mutants.tsv
[ -f "$table" ] || printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\n' > "$table"

# fixed operator list, tried in this order on each drawn line: from#to
operators=(' == # != ' ' != # == ' ' && # || ' ' || # && ' "1'b1#1'b0" "1'b0#1'b1" ' + # - ' ' - # + ' ' & # | ' ' | # & ' ' ^ # | ' ' < # <= ' ' > # >= ' ' >= # > ')
control_pattern='valid|ready|state|_en\b|enable|stall|flush|hold|req|grant|sel|busy|done|fire|alarm|halt|kill|hit|match|full|empty|pending'

candidates() {
  local file
  for file in "$@"; do
    grep -nE "(==|!=|&&|\|\||1'b[01]| \+ | - | & | \| | \^ | < | > | >= )" "$file" |
      grep -vE '^[0-9]+:\s*(//|input|output|localparam|parameter|`)' |
      grep -vE "^[0-9]+:\s*[A-Za-z_0-9.]+\s*<=\s*\{[^}]*\{1'b[01]\}\};" |
      sed "s|^|$file:|"
  done
}

pick() {
  local kind=$1 want=$2
  shift 2
  if [ "$kind" = control ]; then
    candidates "$@" | grep -E "$control_pattern" || true
  else
    candidates "$@" | grep -vE "$control_pattern" || true
  fi | shuf --random-source=<(yes "$unit-$kind") -n "$want"
}

last_id=$(tail -n +2 "$table" | cut -f1 | sed 's/^M0*//' | sort -n | tail -1)
next_id=$((${last_id:-0} + 1))
half=$((count / 2))
for kind in control data; do
  want=$half
  [ "$kind" = data ] && want=$((count - half))
  while IFS= read -r hit; do
    file=${hit%%:*}
    rest=${hit#*:}
    line=${rest%%:*}
    text=${rest#*:}
    old=
    new=
    for op in "${operators[@]}"; do
      from=${op%%#*}
      to=${op#*#}
      if [[ "$text" == *"$from"* ]]; then
        old=$from
        new=$to
        break
      fi
    done
    [ -n "$old" ] || continue
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$test" >> "$table"
    next_id=$((next_id + 1))
  done < <(pick "$kind" "$want" "$@")
done

# a drawn row holds the operator alone, which is often not unique in its file
bash dv/mutants/run.sh --check || echo "draw: widen the old and new text of the rows above before committing them"
