#!/usr/bin/env bash
# Runs the SymbiYosys proofs of dv/formal (all, or the names given) and fails
# unless every one ends proven. A proof that cannot run, fails, or ends
# undecided or in a time-out counts as failed.
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)
mkdir -p build/formal
# Every proof, or every task of a file with tasks, as FILE or FILE:TASK
proofs() {
  local file
  for file in "$@"; do
    if [[ $file == *:* ]]; then
      echo "$file"
      continue
    fi
    local tasks
    tasks=$(awk '/^\[/ { on = ($0 == "[tasks]") ; next } on && NF { print $1 }' "dv/formal/$file.sby")
    if [ -z "$tasks" ]; then
      echo "$file"
    else
      for task in $tasks; do echo "$file:$task"; done
    fi
  done
}
if [ "$#" -eq 0 ]; then
  set -- $(cd dv/formal && ls *.sby | sed 's/\.sby$//')
fi
set -- $(proofs "$@")
passed=0
failed=0
for name in "$@"; do
  file=${name%%:*}
  task=${name#*:}
  [ "$task" = "$name" ] && task=
  work=$root/build/formal/${name/:/_}
  start=$(date +%s)
  (cd dv/formal && timeout 1800 sby -f -d "$work" "$file.sby" $task > "$work.log" 2>&1)
  status=$(cat "$work/status" 2>/dev/null | awk '{print $1}')
  seconds=$(($(date +%s) - start))
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    # Options of the file, or of the task where a line starts with its name
    read -r mode depth < <(awk -v task="$task" '
      /^\[/ { on = ($0 == "[options]"); next }
      on && $1 == task ":" { $1 = "" ; $0 = $0 }
      on && $1 == "mode" { mode = $2 }
      on && $1 == "depth" { depth = $2 }
      END { print mode, depth }' "dv/formal/$file.sby")
    if [ "$mode" = bmc ]; then
      printf 'PASS  %-24s no failure to depth %d, bounded (%d s)\n' "$name" "$depth" "$seconds"
    elif [ "$mode" = cover ]; then
      printf 'PASS  %-24s every cover reached within depth %d (%d s)\n' "$name" "$depth" "$seconds"
    else
      printf 'PASS  %-24s proven (%d s)\n' "$name" "$seconds"
    fi
  else
    failed=$((failed + 1))
    printf 'FAIL  %-24s %s (%d s), see build/formal/%s.log\n' "$name" "${status:-did not run}" "$seconds" "${name/:/_}"
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
