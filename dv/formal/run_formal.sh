#!/usr/bin/env bash
# =============================================================================
# run_formal.sh : run every SymbiYosys proof and summarize
# =============================================================================
# Usage: dv/formal/run_formal.sh [build directory]
# Runs each task of every dv/formal/*.sby in turn. Any result other than PASS
# (a failure, an error, a time-out or an undecided induction) fails the run.

set -u -o pipefail

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
FORMAL_DIR="$ROOT/dv/formal"
BUILD=$(realpath -m "${1:-$ROOT/build/formal}")
LIMIT=${FORMAL_LIMIT:-1800}

# yosys-abc hangs where TMPDIR is long
export TMPDIR=/tmp

for tool in sby yosys yices-smt2 timeout; do
  command -v "$tool" > /dev/null || { echo "ERROR: $tool not found on PATH"; exit 1; }
done

mkdir -p "$BUILD"
shopt -s nullglob
proofs=("$FORMAL_DIR"/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "ERROR: no proofs in $FORMAL_DIR"
  exit 1
fi

# option_of <config text> <name>: value of an [options] line, empty if absent
option_of() {
  sed -n "/^\[options\]/,/^\[/{s/^$2[[:space:]]\+\([^[:space:]]\+\).*/\1/p}" <<< "$1" | head -n 1
}

status=0
count=0
# The .sby files name their sources relative to dv/formal.
cd "$FORMAL_DIR" || exit 1

for file in "${proofs[@]}"; do
  name=$(basename "$file" .sby)
  tasks=$(sby --dumptasks "$name.sby" 2> /dev/null)
  [ -n "$tasks" ] || tasks="-"

  for task in $tasks; do
    if [ "$task" = "-" ]; then
      label=$name
      args=("$name.sby")
    else
      label=${name}_$task
      args=("$name.sby" "$task")
    fi
    work="$BUILD/$label"
    config=$(sby --dumpcfg "${args[@]}" 2> /dev/null)
    mode=$(option_of "$config" mode)
    depth=$(option_of "$config" depth)
    engine=$(sed -n '/^\[engines\]/,/^\[/{/^[a-z]/p}' <<< "$config" | head -n 1)
    [ -n "$depth" ] || depth=20

    start=$(date +%s)
    timeout "$LIMIT" sby -f -d "$work" "${args[@]}" > "$BUILD/$label.log" 2>&1
    code=$?
    seconds=$(( $(date +%s) - start ))

    result=$(cat "$work/status" 2> /dev/null | awk '{print $1}')
    if [ $code -eq 124 ]; then
      result=TIMEOUT
    elif [ -z "$result" ]; then
      result=ERROR
    fi

    case "$mode" in
      prove) kind="k-induction depth $depth" ;;
      bmc) kind="bounded, depth $depth" ;;
      cover) kind="cover, depth $depth" ;;
      *) kind="mode '$mode', depth $depth" ;;
    esac
    [[ "$engine" == abc* ]] && kind="$engine"

    printf '%-28s %-6s %-32s %-8s %4d s\n' "$label" "$mode" "$kind" "$result" "$seconds"
    if [ "$result" != PASS ]; then
      status=1
      grep -E "failed assertion|failed cover|Unreached cover|ERROR" "$BUILD/$label.log" | head -n 5 | sed 's/^/    /'
      echo "    log: $BUILD/$label.log"
    fi
    count=$((count + 1))
  done
done

if [ $status -ne 0 ]; then
  echo "ERROR: formal failed ($count runs)"
else
  echo "formal passed ($count runs)"
fi
exit $status
