#!/usr/bin/env bash
# Draw mutant lines for units not yet in the table
set -euo pipefail
cd "$(dirname "$0")/.."

only=${1:-}
table=dv/mutants/table.tsv
left=dv/mutants/left.tsv
allocation=dv/mutants/allocation.txt
control_words='valid|ready|state|count|ptr|busy|marker|last|first|enable|open|start|done|abort|credit|head|tail|full|empty|fire|push|pop'

[ -f "$table" ] || printf 'id\tunit\tkind\tfile\told\tnew\ttest\n' > "$table"
[ -f "$left" ] || printf 'id\tunit\tkind\tfile\told\tnew\treason\n' > "$left"

# fixed operator list, tried in this order on a drawn line
mutate() {
  local line=$1
  local candidates=()
  [[ $line == *" == "* ]] && candidates+=("s/ == / != /")
  [[ $line == *" != "* ]] && candidates+=("s/ != / == /")
  [[ $line == *" && "* ]] && candidates+=("s/ \&\& / || /")
  [[ $line == *" || "* ]] && candidates+=("s/ || / \&\& /")
  [[ $line == *" + "* ]] && candidates+=("s/ + / - /")
  [[ $line == *" - "* ]] && candidates+=("s/ - / + /")
  [[ $line == *" >= "* ]] && candidates+=("s/ >= / > /")
  [[ $line == *" > "* ]] && candidates+=("s/ > / >= /")
  [[ $line == *"1'b1"* ]] && candidates+=("s/1'b1/1'b0/")
  [[ $line == *"1'b0"* ]] && candidates+=("s/1'b0/1'b1/")
  [[ $line == *"!"[a-z\(]* ]] && candidates+=("s/!\([a-z(]\)/\1/")
  [[ $line == *"~"* ]] && candidates+=("s/~//")
  [ ${#candidates[@]} -gt 0 ] || return 1
  printf '%s\n' "${candidates[@]}" | shuf -n 1 --random-source=<(yes "$line")
}

# the rows of the table and of those that left it, without comment and title lines
rows() {
  grep -h -v -e '^#' -e $'^id\t' "$table" "$left" || true
}

# ids continue after the highest ever used, so a row that left keeps its id
next_free_id() {
  rows | cut -f1 | sed 's/^M0*//' | sort -n | tail -n 1 |
    awk '{print $1 + 1} END {if (NR == 0) print 1}'
}
next_id=$(next_free_id)

while read -r unit directory control data; do
  case $unit in ''|\#*) continue ;; esac
  if [ -n "$only" ] && ! echo " $only " | grep -q " $unit "; then
    continue
  fi
  # A unit already drawn is drawn again only for the rows that left the
  # table, on a second seed and from lines not in the table.
  round=""
  if grep -q -P "\t$unit\t" "$table"; then
    have_control=$(grep -c -P "\t$unit\tcontrol\t" "$table" || true)
    have_data=$(grep -c -P "\t$unit\tdata\t" "$table" || true)
    control=$((control > have_control ? control - have_control : 0))
    data=$((data > have_data ? data - have_data : 0))
    if [ $((control + data)) -eq 0 ]; then
      echo "draw: $unit already drawn"
      continue
    fi
    round="-again"
  fi
  if ! ls "$directory"/*.sv >/dev/null 2>&1; then
    echo "draw: $unit has no RTL yet"
    continue
  fi

  # Eligible lines are statements, not declarations or comments. A row
  # names its line by its text, so a line that stands twice in its file is
  # left out.
  candidates=$(grep -n -H -E '(<=|=)' "$directory"/*.sv |
    grep -v -E ':[0-9]+:\s*(//|input|output|logic|localparam|parameter|typedef|import|module)' |
    grep -E '( == | != | && | \|\| | \+ | - | >= | > |1.b[01]|![a-z(]|~)' |
    awk '{file = $0; sub(/:.*/, "", file); text = $0; sub(/^[^:]*:[0-9]+:/, "", text)
      name[NR] = file "\t" text; hit[NR] = $0; count[name[NR]]++}
      END {for (i = 1; i <= NR; i++) if (count[name[i]] == 1) print hit[i]}' || true)
  for kind in control data; do
    count=$control
    pattern="$control_words"
    select=(grep -E "$pattern")
    if [ "$kind" = data ]; then
      count=$data
      select=(grep -v -E "$pattern")
    fi
    [ "$count" -gt 0 ] || continue
    printf '%s\n' "$candidates" | "${select[@]}" |
      grep -v -F -f <(rows | cut -f5 | sed 's/^/:/') |
      shuf -n "$count" --random-source=<(yes "$unit-$kind$round") |
      while IFS= read -r hit; do
        file=${hit%%:*}
        rest=${hit#*:}
        text=${rest#*:}
        if ! expression=$(mutate "$text"); then
          echo "draw: no operator fits $file: $text"
          continue
        fi
        new=$(printf '%s\n' "$text" | sed "$expression")
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$kind" "$file" "$text" "$new" "unassigned" >> "$table"
        next_id=$((next_id + 1))
        echo "draw: $unit $kind $file"
      done
    next_id=$(next_free_id)
  done
done < "$allocation"
