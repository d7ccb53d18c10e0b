#!/usr/bin/env bash
# Draw mutant lines
set -euo pipefail

usage() {
  echo "usage: draw.sh --seed N [--table FILE] [UNIT...]" >&2
  echo "       draw.sh --seed N --since REV --rows N --control N [--table FILE] [UNIT...]" >&2
  exit 2
}

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table="$here/mutants.tsv"
seed=""
since=""
pool_rows=""
pool_control=""
selected=()
while [ $# -gt 0 ]; do
  case "$1" in
    --seed) seed=$2; shift 2 ;;
    --since) since=$2; shift 2 ;;
    --rows) pool_rows=$2; shift 2 ;;
    --control) pool_control=$2; shift 2 ;;
    --table) table=$2; shift 2 ;;
    -h|--help) usage ;;
    -*) usage ;;
    *) selected+=("$1"); shift ;;
  esac
done
[ -n "$seed" ] || usage
if [ -n "$since" ]; then
  [[ "$pool_rows" =~ ^[0-9]+$ && "$pool_control" =~ ^[0-9]+$ ]] || usage
  [ "$pool_control" -le "$pool_rows" ] || usage
  git rev-parse --verify -q "$since^{commit}" > /dev/null || { echo "draw: no revision $since" >&2; exit 1; }
fi
command -v shuf > /dev/null && command -v openssl > /dev/null && command -v python3 > /dev/null \
  || { echo "draw: shuf, openssl and python3 are needed" >&2; exit 1; }
cd "$root"

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Give shuf a byte stream that depends only on the key
stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt < /dev/zero 2> /dev/null
}

# Start a new table with its header
if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs: each row is a one-line fault that run.sh applies to a copy of rtl/ in a build folder, never to the design."
    echo "# ci: "
    printf 'id\tunit\tfile\tline\told\tnew\ttest\tresult\tnotes\n'
  } > "$table"
fi

# Number new rows after the highest id ever given
last_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
removed_max=$(sed -n 's/^# removed M\([0-9]*\).*/\1/p' "$table" | sort -n | tail -n 1)
[ -n "$removed_max" ] && [ "$removed_max" -gt "$last_id" ] && last_id=$removed_max
next_id=$((last_id + 1))
taken=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { print $3 ":" $4 }' "$table")

drawn=0
drawn_control=0
reserved=()
new_rows="$work/rows"
: > "$new_rows"

# Pick each fault and the first test of the unit that builds the file, and add the row
add_row() {
  local unit=$1 tests=$2 kind=$3 place=$4
  local file=${place%:*}
  local line=${place##*:}
  local operator old new test_name="" candidate bench list
  IFS=$'\t' read -r operator old new < <(python3 "$here/mutant_lines.py" fault "$file" "$line" "$seed/$place")
  for candidate in ${tests//,/ }; do
    case "$candidate" in
      unit/*)
        bench=${candidate#unit/}
        list=$(awk -v b="$bench" '$1 == b { print $3 }' "$here/benches.list")
        ;;
      top/*) list=rtl/lt_l2.f ;;
      *) list="" ;;
    esac
    if [ -n "$list" ] && [ -f "$list" ] && grep -qx "$file" "$list"; then
      test_name=$candidate
      break
    fi
  done
  if [ -z "$test_name" ]; then
    echo "draw: no test builds $file, left out"
    return
  fi
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$old" "$new" \
    "$test_name" "not run" "$kind, $operator" >> "$new_rows"
  echo "draw: M$(printf %02d "$next_id") $unit $file:$line $kind, $operator"
  next_id=$((next_id + 1))
  drawn=$((drawn + 1))
  if [ "$kind" = control ]; then drawn_control=$((drawn_control + 1)); fi
}

# List the lines added or changed since a revision, as file:line
changed_lines() {
  local path=$1
  if ! git cat-file -e "$since:$path" 2> /dev/null; then
    awk -v f="$path" '{ print f ":" NR }' "$path"
    return
  fi
  git diff -U0 "$since" -- "$path" | sed -n 's/^@@ -[0-9,]* +\([0-9]*\)\(,\([0-9]*\)\)\{0,1\} @@.*/\1 \3/p' \
    | awk -v f="$path" '{ count = ($2 == "") ? 1 : $2; for (i = 0; i < count; i++) print f ":" ($1 + i) }'
}

# Draw one pool of lines added or changed since a revision, across the selected units
if [ -n "$since" ]; then
  : > "$work/pool"
  while read -r unit rows control tests files; do
    case "$unit" in ''|'#'*) continue ;; esac
    if [ ${#selected[@]} -gt 0 ] && [[ ! " ${selected[*]} " == *" $unit "* ]]; then continue; fi
    paths=()
    for pattern in $files; do
      for path in $pattern; do [ -f "$path" ] && paths+=("$path"); done
    done
    [ ${#paths[@]} -eq 0 ] && continue
    : > "$work/changed"
    for path in "${paths[@]}"; do changed_lines "$path" >> "$work/changed"; done
    [ -s "$work/changed" ] || continue
    python3 "$here/mutant_lines.py" candidates "${paths[@]}" \
      | awk -F'\t' 'NR == FNR { keep[$0] = 1; next } (($2 ":" $3) in keep)' "$work/changed" - \
      | awk -F'\t' -v u="$unit" -v OFS='\t' '{ print u, $1, $2 ":" $3 }' >> "$work/pool"
  done < "$here/units.list"
  printf '%s\n' "$taken" | awk -F'\t' 'NR == FNR { used[$0] = 1; next } !($3 in used)' - "$work/pool" > "$work/free"
  awk -F'\t' '$2 == "control" { print $1 "\t" $3 }' "$work/free" > "$work/control"
  awk -F'\t' '$2 == "data" { print $1 "\t" $3 }' "$work/free" > "$work/data"
  want_control=$pool_control
  want_data=$((pool_rows - pool_control))
  control_count=$(wc -l < "$work/control")
  data_count=$(wc -l < "$work/data")
  if [ "$want_data" -gt "$data_count" ]; then
    want_control=$((want_control + want_data - data_count))
    want_data=$data_count
  fi
  if [ "$want_control" -gt "$control_count" ]; then
    want_data=$((want_data + want_control - control_count))
    want_control=$control_count
  fi
  echo "draw: lines changed since $since in $(cut -f1 "$work/free" | sort -u | paste -sd' ' -):" \
    "$want_control control of $control_count lines, $want_data data of $data_count lines"
  {
    shuf -n "$want_control" --random-source=<(stream "$seed/$since/control") "$work/control" | sed 's/^/control\t/'
    shuf -n "$want_data" --random-source=<(stream "$seed/$since/data") "$work/data" | sed 's/^/data\t/'
  } > "$work/picked"
  while IFS=$'\t' read -r kind unit place; do
    tests=$(awk -v u="$unit" '$1 == u { print $4 }' "$here/units.list")
    add_row "$unit" "$tests" "$kind" "$place"
  done < "$work/picked"
  draw_note="# draw: seed $seed, lines added or changed since $(git rev-parse --short "$since"), $drawn rows, $drawn_control in control logic"
  awk -v note="$draw_note" '!done && !/^#/ { print note; done = 1 } { print }' "$table" > "$work/table"
  cat "$new_rows" >> "$work/table"
  cp "$work/table" "$table"
  echo "draw: $drawn rows added, $drawn_control in control logic; $(grep -c '^M' "$table") rows in $table"
  exit 0
fi

while read -r unit rows control tests files; do
  case "$unit" in ''|'#'*) continue ;; esac
  if [ ${#selected[@]} -gt 0 ] && [[ ! " ${selected[*]} " == *" $unit "* ]]; then continue; fi

  # Expand the unit's files; a unit without files keeps its rows reserved
  paths=()
  for pattern in $files; do
    for path in $pattern; do [ -f "$path" ] && paths+=("$path"); done
  done
  if [ ${#paths[@]} -eq 0 ]; then
    echo "draw: $unit has no RTL yet, $rows rows stay reserved"
    reserved+=("$unit $rows")
    continue
  fi

  # Count what the unit holds already
  have=$(awk -F'\t' -v u="$unit" '$2 == u' "$table" | wc -l)
  have_control=$(awk -F'\t' -v u="$unit" '$2 == u && $9 ~ /^control/' "$table" | wc -l)
  need=$((rows - have))
  if [ "$need" -le 0 ]; then
    echo "draw: $unit has its $rows rows"
    continue
  fi
  want_control=$((control - have_control))
  [ "$want_control" -lt 0 ] && want_control=0
  [ "$want_control" -gt "$need" ] && want_control=$need
  want_data=$((need - want_control))

  # List logic lines not in the table yet, split into control and data
  python3 "$here/mutant_lines.py" candidates "${paths[@]}" > "$work/all"
  printf '%s\n' "$taken" | awk -F'\t' 'NR == FNR { used[$0] = 1; next } !(($2 ":" $3) in used)' - "$work/all" \
    > "$work/free"
  awk -F'\t' '$1 == "control" { print $2 ":" $3 }' "$work/free" > "$work/control"
  awk -F'\t' '$1 == "data" { print $2 ":" $3 }' "$work/free" > "$work/data"
  control_count=$(wc -l < "$work/control")
  data_count=$(wc -l < "$work/data")

  # Take from the other kind only when one runs short
  if [ "$want_data" -gt "$data_count" ]; then
    want_control=$((want_control + want_data - data_count))
    want_data=$data_count
  fi
  if [ "$want_control" -gt "$control_count" ]; then
    want_data=$((want_data + want_control - control_count))
    want_control=$control_count
  fi
  echo "draw: $unit: $need rows ($want_control control of $control_count lines, $want_data data of $data_count lines)"

  # Draw the lines
  {
    shuf -n "$want_control" --random-source=<(stream "$seed/$unit/control") "$work/control" | sed 's/^/control\t/'
    shuf -n "$want_data" --random-source=<(stream "$seed/$unit/data") "$work/data" | sed 's/^/data\t/'
  } > "$work/picked"

  # Pick each fault and the first test that builds the file
  while IFS=$'\t' read -r kind place; do
    add_row "$unit" "$tests" "$kind" "$place"
  done < "$work/picked"
done < "$here/units.list"

# Record the draw in the header and append its rows
reserve_note=""
[ ${#reserved[@]} -gt 0 ] && reserve_note="; reserved for units without RTL: $(IFS=,; echo "${reserved[*]}" | sed 's/,/, /g')"
draw_note="# draw: seed $seed, $drawn rows, $drawn_control in control logic$reserve_note"
awk -v note="$draw_note" '!done && !/^#/ { print note; done = 1 } { print }' "$table" > "$work/table"
cat "$new_rows" >> "$work/table"
cp "$work/table" "$table"
echo "draw: $drawn rows added, $drawn_control in control logic; $(grep -c '^M' "$table") rows in $table"
