#!/usr/bin/env bash
# ============================================================================
# mutant_draw.sh : draw one-line RTL faults into the mutant table
# ============================================================================
# usage: mutant_draw.sh SEED COUNT FILE...
set -euo pipefail
seed=$1 count=$2
shift 2
files=("$@")
table=dv/mutants/mutants.tsv

# Fault operators as from@@to, the first that matches the drawn line is used
operators=(
  '==@@!='
  '!=@@=='
  '&&@@||'
  '||@@&&'
  "1'b1@@1'b0"
  "1'b0@@1'b1"
  ' + @@ - '
  ' - @@ + '
  ' & @@ | '
  ' | @@ & '
  ' ^ @@ & '
  '!(@@('
  '~(@@('
)

control_words='(if *\(|case|\?|==|!=|&&|\|\||valid|state|enable|ready|credit|grant|req|ack|veto|done|last|pop|busy|owner)'

candidates() {
  grep -nE "==|!=|&&|\|\||1'b[01]| [-+&|^] |!\(|~\(" "${files[@]}" \
    | grep -vE "^[^:]+:[0-9]+:[[:space:]]*(//|assert|cover|assume|\\\$|localparam|parameter|typedef|input|output|import)" \
    | grep -v unused \
    | while IFS= read -r hit; do
        file=${hit%%:*} rest=${hit#*:} line=${rest%%:*} text=${rest#*:}
        if [[ "$text" =~ $control_words ]]; then class=control; else class=data; fi
        [ "$class" = "$1" ] && echo "$file:$line"
      done
}

random_source() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt < /dev/zero 2> /dev/null; }

[ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' > "$table"
half=$((count / 2))
for class in control data; do
  n=$half
  [ "$class" = data ] && n=$((count - half))
  while IFS=: read -r file line; do
    old=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')
    new=
    for op in "${operators[@]}"; do
      from=${op%%@@*} to=${op#*@@}
      if [[ "$old" == *"$from"* ]]; then
        new=${old/"$from"/"$to"}
        break
      fi
    done
    [ -n "$new" ] || continue
    # Rows that left the table keep their ids, so a new row takes the next one
    last=$(sed -n 's/^M0*\([0-9][0-9]*\)\t.*/\1/p' "$table" | sort -n | tail -1)
    id=$(( ${last:-0} + 1 ))
    unit=$(basename "$file" .sv | sed -E 's/^grm_([a-z0-9]+).*/\1/')
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\tunit_%s\n' "$id" "$file" "$line" "$class" "$old" "$new" "$unit" >> "$table"
  done < <(candidates "$class" | shuf -n "$n" --random-source=<(random_source))
done
