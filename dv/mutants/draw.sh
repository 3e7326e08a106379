#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
export LC_ALL=C

for tool in openssl shuf awk; do
  command -v $tool >/dev/null || { echo "missing tool: $tool" >&2; exit 1; }
done

here=dv/mutants
rows=30
per_unit=3

# BLOCK
# Each block has its own table, seed, ids and test lists. BLOCK=dll draws the
# data link layer's rows.
case ${BLOCK:-tl} in
  tl)
    table=$here/table.tsv
    seed=huntite-tl-mutants
    prefix=m
    unit_lists=(rtl/*/*.f)
    test_lists=(dv/unit/*/tests.txt dv/tests/tests.txt)
    ;;
  dll)
    table=$here/dll_table.tsv
    seed=huntite-dll-mutants
    prefix=d
    unit_lists=(rtl/dll/hnt_dll_*.f)
    test_lists=(dv/dll/unit/*/tests.txt dv/dll/tests.txt)
    ;;
  *)
    echo "unknown BLOCK ${BLOCK}" >&2
    exit 1
    ;;
esac

# Fixed byte stream for shuf, one per name, so that each draw repeats exactly.
stream() {
  openssl enc -aes-256-ctr -pass pass:"$seed/$1" -nosalt </dev/zero 2>/dev/null
}

# UNITS AND THEIR TESTS
units=()
for list in "${unit_lists[@]}"; do
  case $list in
    rtl/common/* | rtl/macros/* | rtl/dll/hnt_dll.f) continue ;;
  esac
  [ "${BLOCK:-tl}" = dll ] || [ "${list#rtl/dll/}" = "$list" ] || continue
  units+=("$(basename "$list" .f)")
done

# A unit without a test bench of its own is caught by the block's first
# random top-level test.
unit_test() {
  local tests
  tests=$(cat "${test_lists[@]}" | grep -v -E '^\s*(#|$)' | awk -v u="$1" '$3 == u')
  if [ -z "$tests" ] && [ "${BLOCK:-tl}" = dll ]; then
    tests=$(cat "${test_lists[@]}" | grep -v -E '^\s*(#|$)' | awk '$3 == "hnt_dll_top"')
  fi
  { grep -m 1 -E '^\S*random' <<<"$tests" || head -n 1 <<<"$tests"; } | awk '{ print $1 }'
}

# CANDIDATE LINES
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for unit in "${units[@]}"; do
  list=$(ls rtl/*/"$unit".f | head -n 1)
  dir=$(dirname "$list")
  for file in $(grep -v -E '^\s*(-|#|$)' "$list"); do
    awk -v unit="$unit" -v path="$dir/$file" -f $here/candidates.awk $here/operators.tsv "$dir/$file"
  done
done >"$candidates"

pool() {
  awk -F '\t' -v u="$1" -v k="$2" '$1 == u && $4 == k' "$candidates" | shuf --random-source=<(stream "$1/$2")
}

row() {
  local id=$1 line=$2 test
  test=$(unit_test "$(cut -f1 <<<"$line")")
  if [ -z "$test" ]; then
    echo "no test names $(cut -f1 <<<"$line") as its unit" >&2
    exit 1
  fi
  printf '%s\t%s\t%s\tdrawn\n' "$id" "$(cut -f1-6 <<<"$line")" "$test"
}

# ONE ROW MORE
if [ "${1:-}" = --add ]; then
  if [ $# -ne 3 ]; then
    echo "usage: draw.sh [--add UNIT control|data]" >&2
    exit 1
  fi
  unit=$2
  kind=$3
  [ -f "$table" ] || { echo "no table to add to" >&2; exit 1; }
  # Ids of rows that left the table stay retired, so an id is never reused.
  last=$({ tail -n +2 "$table" | cut -f1; cut -d ' ' -f1 "$here/retired.txt" 2>/dev/null; } |
    sed "s/^$prefix//" | sort -n | tail -n 1)
  id=$(printf '%s%02d' "$prefix" $((10#$last + 1)))
  while IFS= read -r line; do
    key=$(cut -f2,5 <<<"$line")
    if ! cut -f3,6 "$table" | grep -q -x -F "$key"; then
      row "$id" "$line" >>"$table"
      exit 0
    fi
  done < <(pool "$unit" "$kind")
  echo "no line of $unit left for $kind" >&2
  exit 1
fi

# FIRST DRAW
if [ -f "$table" ]; then
  echo "$table exists: later draws only add rows (--add)" >&2
  exit 1
fi
if [ $((per_unit * ${#units[@]})) -gt $rows ]; then
  echo "${#units[@]} units do not fit $per_unit rows each in $rows" >&2
  exit 1
fi

# Every unit gets three rows and the rest go to units in drawn order. Data
# rows are dealt round-robin in the same order, one per unit and round, while
# the unit still has room and data lines, so that half of the rows are data.
mapfile -t order < <(printf '%s\n' "${units[@]}" | shuf --random-source=<(stream order))
declare -A quota data
for unit in "${units[@]}"; do
  quota[$unit]=$per_unit
  data[$unit]=0
done
for ((i = 0; i < rows - per_unit * ${#units[@]}; i++)); do
  unit=${order[i % ${#order[@]}]}
  quota[$unit]=$((quota[$unit] + 1))
done
dealt=0
while [ $dealt -lt $((rows / 2)) ]; do
  progress=0
  for unit in "${order[@]}"; do
    have=$(awk -F '\t' -v u="$unit" '$1 == u && $4 == "data"' "$candidates" | wc -l)
    if [ $dealt -lt $((rows / 2)) ] && [ "${data[$unit]}" -lt "${quota[$unit]}" ] && [ "${data[$unit]}" -lt "$have" ]; then
      data[$unit]=$((data[$unit] + 1))
      dealt=$((dealt + 1))
      progress=1
    fi
  done
  if [ $progress -eq 0 ]; then
    echo "too few data lines for half of $rows rows" >&2
    exit 1
  fi
done

picked=$(mktemp)
trap 'rm -f "$candidates" "$picked"' EXIT
for unit in "${units[@]}"; do
  control=$((quota[$unit] - data[$unit]))
  if [ "$(awk -F '\t' -v u="$unit" '$1 == u && $4 == "control"' "$candidates" | wc -l)" -lt $control ]; then
    echo "too few control lines in $unit" >&2
    exit 1
  fi
  pool "$unit" data | awk -v n="${data[$unit]}" 'NR <= n'
  pool "$unit" control | awk -v n=$control 'NR <= n'
done >"$picked"

{
  printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\tstatus\n'
  id=0
  while IFS= read -r line; do
    id=$((id + 1))
    row "$(printf '%s%02d' "$prefix" $id)" "$line"
  done <"$picked"
} >"$table.new"
mv "$table.new" "$table"
echo "$(($(wc -l <"$table") - 1)) rows written to $table"
