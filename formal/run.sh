#!/usr/bin/env bash
# Formal proof runner
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "${1:-$root/build/formal}" && cd "${1:-$root/build/formal}" && pwd)

# Stop each task after FORMAL_TIMEOUT seconds and count it as failed
limit=${FORMAL_TIMEOUT:-1800}
failed=0
passed=0

# Print the value of an [options] key for one task, honouring task tags
option() {
  awk -v task="$2" -v key="$3" '
    /^\[/ { in_options = ($0 == "[options]"); next }
    in_options && NF {
      line = $0; tags = ""
      if (match(line, /^[^:]*:/)) { tags = substr(line, 1, RLENGTH - 1); line = substr(line, RLENGTH + 1) }
      split(line, words, " ")
      if (words[1] != key) next
      if (tags == "" || (" " tags " ") ~ (" " task " ")) value = words[2]
    }
    END { print value }' "$1"
}

# List the tasks of one .sby file, or one unnamed task
tasks() {
  awk '/^\[/ { in_tasks = ($0 == "[tasks]"); next } in_tasks && NF && !/^#/ { print $1 }' "$1"
}

# Check every proof folder for its .sby file
for dir in "$root"/formal/*/; do
  unit=$(basename "$dir")
  if ! ls "$dir"*.sby >/dev/null 2>&1; then
    echo "formal: $unit has no formal task yet (no .sby file)"
  fi
done

command -v sby >/dev/null || { echo "formal: FAIL: sby not on PATH"; exit 1; }
shopt -s nullglob
files=("$root"/formal/*/*.sby)
[ ${#files[@]} -gt 0 ] || { echo "formal: FAIL: no .sby file under formal/"; exit 1; }

# Run each task into its own folder
for sby_file in "${files[@]}"; do
  unit=$(basename "$(dirname "$sby_file")")
  name=$(basename "$sby_file" .sby)
  task_list=$(tasks "$sby_file")
  for task in ${task_list:-""}; do
    label="$unit${task:+/$task}"
    [ "$name" = "$unit" ] || label="$unit/$name${task:+/$task}"
    work="$build/$name${task:+_$task}"
    mode=$(option "$sby_file" "$task" mode)
    depth=$(option "$sby_file" "$task" depth)
    case "$mode" in
      bmc|cover) bound="depth ${depth:-20}" ;;
      prove) bound="unbounded${depth:+, induction depth $depth}" ;;
      *) bound="mode ${mode:-unset}" ;;
    esac
    echo "formal: running $label ($mode, $bound, limit ${limit} s)"
    start=$(date +%s)
    (cd "$(dirname "$sby_file")" && timeout "$limit" sby -f -d "$work" "$(basename "$sby_file")" $task) \
      >"$work.log" 2>&1
    code=$?
    seconds=$(( $(date +%s) - start ))
    verdict=$(awk 'NR == 1 { print $1 }' "$work/status" 2>/dev/null)
    if [ $code -eq 124 ]; then
      verdict=TIMEOUT
    fi
    verdict=${verdict:-ERROR}
    # Pass only on a PASS status with a clean exit, so a crash or missing status fails
    if [ "$verdict" = PASS ] && [ $code -eq 0 ]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
      tail -n 5 "$work.log" | sed 's/^/  /'
    fi
    echo "formal: $label: $verdict ($mode, $bound, $seconds s, log $work.log)"
  done
done

echo "formal: $passed passed, $failed failed"
[ $failed -eq 0 ]
