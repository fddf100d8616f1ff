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

# operators, tried in random order until one changes the line
mutate() {
  local text="$1" operator result
  # stuck-at goes last because it fits almost every line
  for operator in $(printf '%s\n' invert eqswap offbyone andor dropterm | shuf) stuck; do
    case "$operator" in
      invert) result=$(echo "$text" | sed -E '0,/if \((.*)\) begin/s//if (!(\1)) begin/') ;;
      eqswap) result=$(echo "$text" | sed -E 's/==/!@/; t; s/!=/==/' | sed 's/!@/!=/') ;;
      offbyone) result=$(echo "$text" | sed -E "s/\+ 1'b1/+ 2'd2/; t; s/- 1'b1/- 2'd2/; t; s/(DEPTH|N|WIDTH) - 1/\1 - 2/") ;;
      andor) result=$(echo "$text" | sed -E 's/&&/@@/; t x; s/\|\|/\&\&/; b; :x; s/@@/||/') ;;
      stuck) result=$(echo "$text" | sed -E "s/^([[:space:]]*(assign[[:space:]]+)?[A-Za-z_][][A-Za-z0-9_:+*-]*[[:space:]]*<?=[[:space:]]*).*;[[:space:]]*$/\1'$(shuf -n 1 -e 0 1);/") ;;
      dropterm) result=$(echo "$text" | sed -E 's/ (&|\||\^) ~?[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])?//') ;;
    esac
    if [ "$result" != "$text" ]; then
      echo "$result"
      return 0
    fi
  done
  return 1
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
    *) echo "lib_$base" ;;
  esac
}

# take lines from each class until its share has a fault
next_id=$(awk -F'\t' 'NR > 2 {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 1}' "$table")
draw_from() {
  local lines="$1" want="$2" made=0 row file rest line text new
  while IFS= read -r row; do
    [ "$made" -ge "$want" ] && break
    [ -z "$row" ] && continue
    file=${row%%:*}
    rest=${row#*:}
    line=${rest%%:*}
    text=$(sed -n "${line}p" "$file")
    if new=$(mutate "$text"); then
      printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$text" "$new" "$(test_for "$file")" >> "$table"
      next_id=$((next_id + 1))
      made=$((made + 1))
    fi
  done <<< "$lines"
  if [ "$made" -lt "$want" ]; then
    echo "only $made of $want faults drawn" >&2
  fi
}

draw_from "$control" "$control_count"
draw_from "$datapath" "$datapath_count"
