#!/usr/bin/env bash
# runs every proof of dv/formal, each task of a .sby file on its own; a proof
# passes only if the prover ends with PASS, and a failed, undecided or
# timed-out proof fails the run
set -euo pipefail

build=build/formal
jobs=4
timeout=600
one=
while [ $# -gt 0 ]; do
  case $1 in
    --build) build=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout=$2; shift 2 ;;
    --one) one=$2; shift 2 ;;
    *) echo "unknown option $1" >&2; exit 2 ;;
  esac
done
command -v sby > /dev/null || { echo "sby not found"; exit 1; }

# one proof: name, .sby file and task, result in $build/<name>.result
if [ -n "$one" ]; then
  read -r name file task <<< "$one"
  work=$build/$name
  rm -rf "$work"
  started=$SECONDS
  status=0
  args=(-f -d "$work" "$file")
  [ "$task" = - ] || args+=("$task")
  timeout --kill-after=10 "$timeout" sby "${args[@]}" > "$build/$name.log" 2>&1 || status=$?
  seconds=$((SECONDS - started))

  # the provers run in process groups of their own, so a prover that outlives
  # a timed-out or killed sby is found by this proof's session and killed
  if [ "$(ps -o sid= -p $$ | tr -d ' ')" = "$$" ]; then
    leftover=$(pgrep -s $$ | grep -vx "$$" || true)
    [ -z "$leftover" ] || kill -KILL $leftover 2> /dev/null || true
  fi

  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    verdict=TIMEOUT
  elif [ "$status" -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$build/$name.log"; then
    verdict=PASS
  elif grep -q 'DONE (FAIL' "$build/$name.log"; then
    verdict=FAIL
  else
    verdict=ERROR
  fi
  echo "$verdict $name ${seconds}s" > "$build/$name.result"
  exit 0
fi

# every task of every .sby file
mkdir -p "$build"
proofs=()
for file in dv/formal/*/*.sby; do
  base=$(basename "$file" .sby)
  tasks=$(awk '/^\[/ { section = $0; next } section == "[tasks]" && NF { print $1 }' "$file")
  if [ -z "$tasks" ]; then
    proofs+=("$base $file -")
  else
    for task in $tasks; do
      proofs+=("${base}_$task $file $task")
    done
  fi
done
[ ${#proofs[@]} -gt 0 ] || { echo "no proofs found under dv/formal"; exit 1; }

rm -f "$build"/*.result
# each proof in a session of its own, so its provers can be found and killed
printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} setsid --wait bash "$0" --one {} \
  --build "$build" --timeout "$timeout"

passed=0
failed=0
for proof in "${proofs[@]}"; do
  name=${proof%% *}
  result=$(cat "$build/$name.result" 2>/dev/null || echo "ERROR $name no result")
  case $result in
    PASS*) passed=$((passed + 1)); echo "$result" ;;
    *) failed=$((failed + 1)); echo "$result (see $build/$name.log)" ;;
  esac
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
