#!/usr/bin/env bash
# Mutant draw
set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
random_source=$here/random_source.bin
unit=""
test_name="-"
class=""
since=""

while [[ $# -gt 2 ]]; do
  case $1 in
    --unit) unit=$2; shift 2 ;;
    --test) test_name=$2; shift 2 ;;
    --class) class=$2; shift 2 ;;
    --changed-since) since=$2; shift 2 ;;
    *) echo "draw: unknown option $1" >&2; exit 2 ;;
  esac
done
[[ $# -eq 2 ]] || { echo "usage: draw.sh [--unit NAME] [--test NAME] [--class control|datapath] [--changed-since REV] UNIT-FILES N" >&2; exit 2; }
unit_files=$1
count=$2
cd "$root"

# Expand the unit's files
if [[ $unit_files == *.f && -f $unit_files ]]; then
  list_dir=$(dirname "$unit_files")
  files=()
  for word in $(sed -e 's://.*::' -e 's:#.*::' "$unit_files"); do
    [[ $word == [+-]* ]] && continue
    [[ -f $word ]] || word=$list_dir/$word
    files+=("$word")
  done
else
  read -r -a files <<< "$unit_files"
fi
[[ -n $unit ]] || unit=$(basename "${files[0]%.*}")

# Find lines that are statements with at least one operator
candidates=$(mktemp)
trap 'rm -f "$candidates" "$candidates".*' EXIT
awk -f "$here/operators.awk" -v mode=scan "${files[@]}" > "$candidates"

# Keep only lines added or changed since REV, when asked
if [[ -n $since ]]; then
  git diff -U0 "$since" -- "${files[@]}" | awk '
    /^\+\+\+ / { file = substr($2, 3) }
    /^@@ / { split($3, span, ","); first = substr(span[1], 2) + 0; count = (span[2] == "") ? 1 : span[2] + 0
             for (n = first; n < first + count; n++) print file "\t" n }' > "$candidates.changed"
  awk -F '\t' 'NR == FNR { changed[$1 FS $2] = 1; next } ($1 FS $2) in changed' \
    "$candidates.changed" "$candidates" > "$candidates.kept"
  mv "$candidates.kept" "$candidates"
fi

# Leave out lines that the table already holds
awk -F '\t' 'NR == FNR { if ($1 !~ /^#/) taken[$2 FS $3] = 1; next } !(($1 FS $2) in taken)' \
  "$table" "$candidates" > "$candidates.free"

# Draw half from control and half from datapath lines, or all from one class
control=$(( (count + 1) / 2 ))
datapath=$(( count - control ))
case $class in
  control) control=$count; datapath=0 ;;
  datapath) control=0; datapath=$count ;;
  "") ;;
  *) echo "draw: unknown class $class" >&2; exit 2 ;;
esac
grep -P '\tcontrol\t' "$candidates.free" > "$candidates.control" || true
grep -P '\tdatapath\t' "$candidates.free" > "$candidates.datapath" || true
shuf -n "$control" --random-source="$random_source" "$candidates.control" > "$candidates.drawn"
shuf -n "$datapath" --random-source="$random_source" "$candidates.datapath" >> "$candidates.drawn"
drawn=$(wc -l < "$candidates.drawn")
if [[ $drawn -lt $count ]]; then
  echo "draw: only $drawn of $count lines could be drawn" >&2
fi

# Number on from the last row
last=$(awk -F '\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > last) last = n } END { print last + 0 }' "$table")

# Pick one operator for each line and append its row
while IFS=$'\t' read -r file line class operators code; do
  last=$((last + 1))
  id=$(printf 'm%03d' "$last")
  read -r -a choices <<< "${operators//,/ }"
  checksum=$(printf '%s:%s' "$file" "$line" | cksum | cut -d ' ' -f 1)
  operator=${choices[$((checksum % ${#choices[@]}))]}
  new_code=$(printf '%s\n' "$code" | awk -f "$here/operators.awk" -v mode=apply -v operator="$operator")
  row_unit=$unit
  row_test=$test_name
  # Take the unit and test of a by-file draw from units.tsv
  if [[ $unit == by-file ]]; then
    row_unit=$(awk -F '\t' -v name="$(basename "$file")" '$1 == name { print $2 }' "$here/units.tsv")
    row_test=$(awk -F '\t' -v name="$(basename "$file")" '$1 == name { print $3 }' "$here/units.tsv")
    [[ -n $row_unit && -n $row_test ]] || { echo "draw: $file is not in units.tsv" >&2; exit 2; }
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' \
    "$id" "$file" "$line" "$code" "$new_code" "$row_test" "$row_unit" "$class" >> "$table"
  echo "draw: $id $file:$line $class $operator"
done < "$candidates.drawn"
