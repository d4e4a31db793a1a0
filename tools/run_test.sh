#!/usr/bin/env bash
# Exits 0 even when the test fails, so that make goes on with the other tests.
# The verdict is in the test folder (result and log).
set -u

name=${TEST_NAME:?}
dir=${TEST_DIR:?}
rm -rf "$dir"
mkdir -p "$dir"
log=$dir/log
result=$dir/result

finish() {
  echo "exit=$1" > "$result"
  exit 0
}

# expand nested file lists into one flat list
flatten() {
  local list=$1 depth=$2 line
  if [ "$depth" -gt 8 ]; then
    echo "file lists nested too deep at $list" >&2
    return 1
  fi
  if [ ! -f "$list" ]; then
    echo "missing file list $list" >&2
    return 1
  fi
  while read -r line || [ -n "$line" ]; do
    line=${line%%#*}
    line=${line%%//*}
    set -- $line
    [ $# -eq 0 ] && continue
    if [ "$1" = "-f" ]; then
      flatten "$2" $((depth + 1)) || return 1
    else
      echo "$line"
    fi
  done < "$list"
}

(
  echo "test $name: top ${TEST_TOP:-}, seed ${TEST_SEED:-}"
  if [ -n "${TEST_GEN:-}" ]; then
    echo "gen: $TEST_GEN"
    if ! bash -c "$TEST_GEN"; then
      echo "gen step failed"
      exit 1
    fi
  fi
  flatten "${TEST_LIST:?}" 0 > "$dir/files.f" || exit 1
) >> "$log" 2>&1 || finish 1

mode=sim
if [ -n "${TEST_BUILD_ONLY:-}" ]; then
  mode=elab
fi
args=("$mode" -f "$dir/files.f" --top "${TEST_TOP:?}")
if [ "$mode" = sim ]; then
  args+=(--seed "${TEST_SEED:?}")
fi
for param in ${TEST_PARAMS:-}; do
  args+=(-G "$param")
done
if [ "$mode" = sim ] && [ -n "${TEST_DUT:-}" ]; then
  # a dotted name is an instance path, a plain one a module
  if [[ $TEST_DUT == *.* ]]; then
    args+=(--two-state="random:$TEST_SEED" --two-state-scope "$TEST_DUT")
  else
    args+=(--two-state="random:$TEST_SEED" --two-state-module "$TEST_DUT")
  fi
fi
if [ "$mode" = sim ]; then
  args+=("+test_dir=$dir")
  for plusarg in ${TEST_PLUSARGS:-}; do
    args+=("$plusarg")
  done
fi

echo "poppy ${args[*]}" >> "$log"
poppy "${args[@]}" >> "$log" 2>&1
finish $?
