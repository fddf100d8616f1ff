#!/usr/bin/env bash
# Draw one-line RTL faults for one unit and append them to dv/mutants/mutants.tsv
# usage: scripts/mutants_draw.sh <unit> <count> [test]   (unit lib maps each file to its lib_ test)
set -euo pipefail

unit="$1"
count="$2"
test_name="${3:-}"
table=dv/mutants/mutants.tsv

if [ ! -f "$table" ]; then
  printf '# Deliberate test bugs: every row is a one-line fault that its test must catch. Never apply to the RTL.\n' > "$table"
  printf 'id\tunit\tfile\tline\told\tnew\ttest\n' >> "$table"
fi

# candidate lines: simulated statements with an operator, skipping declarations,
# comments, loops, port connections and the macro branch of the RAM wrappers
candidates=$(awk '
  FNR == 1 { macro = 0 }
  /`ifndef RSF_SRAM_MACROS/ { macro = 0; next }
  /`else/ { macro = 1; next }
  /`endif/ { macro = 0; next }
  macro { next }
  /^[[:space:]]*(\/\/|input|output|wire|reg|localparam|parameter|integer|genvar|module|for )/ { next }
  /^[[:space:]]*\.[a-z_]+[[:space:]]*\(/ { next }
  /(<=|=|if \()/ { print FILENAME ":" FNR ":" $0 }
' rtl/"$unit"/*.v)
control_re='if \(|case|_en\b|\ben\b|valid|ready|state|push|pop|advance|req|grant|full|empty|pending|test_active|_sel'
control=$(echo "$candidates" | grep -E "$control_re" | shuf || true)
datapath=$(echo "$candidates" | grep -v -E "$control_re" | shuf || true)

control_count=$(((count + 1) / 2))
datapath_count=$((count - control_count))

# Operator weights. Faults that tests tend to miss come first: a relation
# moved by one, a dropped term, an inverted condition and an off-by-one. A
# signal tied to a constant is caught by nearly any test, so it is rare.
weights="relop:4 dropterm:4 invert:3 offbyone:3 eqswap:1 andor:1 stuck:1"
pool=$(for weight in $weights; do for _ in $(seq "${weight#*:}"); do echo "${weight%:*}"; done; done)

# The left-hand side stays as it is, so an expression operator never hits
# the non-blocking assignment.
mutate() {
  local operator="$1" text="$2" head body
  head=$(echo "$text" | sed -nE 's/^([^<>=!]*<?= ).*$/\1/p')
  body=${text#"$head"}
  case "$operator" in
    relop) body=$(echo "$body" | sed -E 's/ (<=|>=|<|>) / @\1@ /; T; s/@<=@/</; t; s/@>=@/>/; t; s/@<@/<=/; t; s/@>@/>=/') ;;
    dropterm) body=$(echo "$body" | sed -E 's/ (&&|&) [!~]?[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])?([;)]| &)/\3/') ;;
    invert) body=$(echo "$body" | sed -E 's/if \((.*)\) begin/if (!(\1)) begin/; t; s/^([^?]+) \? /!(\1) ? /') ;;
    offbyone) body=$(echo "$body" | perl -pe 's/([+-] )1\x27b1/${1}2\x27d2/ or s/(\d+\x27d|\[|[+-] )(\d+)(?![\x27\d])/$1 . ($2 > 0 ? $2 - 1 : $2 + 1)/e') ;;
    eqswap) body=$(echo "$body" | sed -E 's/ == / @@ /; t x; s/ != / == /; b; :x; s/@@/!=/') ;;
    andor) body=$(echo "$body" | sed -E 's/&&/@@/; t x; s/\|\|/\&\&/; b; :x; s/@@/||/') ;;
    stuck) if [ -n "$head" ]; then body="'$(shuf -n 1 -e 0 1);"; fi ;;
  esac
  echo "$head$body"
}

test_for() {
  local file="$1" base
  if [ -n "$test_name" ]; then
    echo "$test_name"
    return
  fi
  base=$(basename "$file" .v)
  base=${base#rsf_}
  case "$base" in
    secded_enc | secded_dec) echo lib_secded ;;
    secded_enc_w | secded_dec_w) echo lib_secded_w ;;
    sync2 | rst_sync) echo lib_sync ;;
    tv_seq) echo lib_seqcmp_chk ;;
    *) echo "lib_$base" ;;
  esac
}

# Each fault draws its operator first and then the first shuffled line of
# its class where that operator applies. Lines with a row already are skipped.
next_id=$(awk -F'\t' 'NR > 2 {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 1}' "$table")
used=$(awk -F'\t' 'NR > 2 {print $3 ":" $4}' "$table")
draw_from() {
  local lines="$1" want="$2" made=0 operators="$pool" operator row file rest line text new found
  while [ "$made" -lt "$want" ] && [ -n "$operators" ]; do
    operator=$(echo "$operators" | shuf -n 1)
    found=0
    while IFS= read -r row; do
      [ -z "$row" ] && continue
      file=${row%%:*}
      rest=${row#*:}
      line=${rest%%:*}
      echo "$used" | grep -qxF "$file:$line" && continue
      text=$(sed -n "${line}p" "$file")
      new=$(mutate "$operator" "$text")
      if [ "$new" != "$text" ]; then
        printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$text" "$new" "$(test_for "$file")" >> "$table"
        used+=$'\n'"$file:$line"
        next_id=$((next_id + 1))
        made=$((made + 1))
        found=1
        break
      fi
    done <<< "$lines"
    if [ "$found" -eq 0 ]; then
      operators=$(echo "$operators" | grep -vx "$operator" || true)
    fi
  done
  if [ "$made" -lt "$want" ]; then
    echo "only $made of $want faults drawn" >&2
  fi
}

draw_from "$control" "$control_count"
draw_from "$datapath" "$datapath_count"
