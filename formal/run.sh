#!/usr/bin/env bash
# Formal proof runner
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "${1:-$root/build/formal}" && cd "${1:-$root/build/formal}" && pwd)

# Stop each task after FORMAL_TIMEOUT seconds and count it as failed
limit=${FORMAL_TIMEOUT:-1800}
failed=0
passed=0
known_open=0

# Known issues: tasks that do not pass yet, each with its reason. They run with a shorter limit and are
# reported, but do not fail the run.
declare -A known=()
known_limit=${FORMAL_KNOWN_TIMEOUT:-300}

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

# Run one task into its own folder and write its verdict line beside the log
run_task() {
  local sby_file=$1 task=$2 label=$3 work=$4 mode=$5 bound=$6
  local start code seconds verdict task_limit=$limit
  [ -z "${known[$label]:-}" ] || task_limit=$known_limit
  start=$(date +%s)
  (cd "$(dirname "$sby_file")" && timeout "$task_limit" sby -f -d "$work" "$(basename "$sby_file")" $task) \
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
    echo "formal: $label: PASS ($mode, $bound, $seconds s, log $work.log)" >"$work.verdict"
  else
    {
      echo "formal: $label: $verdict ($mode, $bound, $seconds s, log $work.log)"
      tail -n 5 "$work.log" | sed 's/^/  /'
    } >"$work.verdict"
  fi
  cat "$work.verdict"
}

# Start every task, at most FORMAL_JOBS at a time
jobs_max=${FORMAL_JOBS:-1}
works=()
labels=()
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
    while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do
      wait -n
    done
    rm -f "$work.verdict"
    echo "formal: running $label ($mode, $bound, limit $([ -n "${known[$label]:-}" ] && echo "$known_limit" || echo "$limit") s)"
    run_task "$sby_file" "$task" "$label" "$work" "$mode" "$bound" &
    works+=("$work")
    labels+=("$label")
  done
done
wait

# Count the verdicts, and fail a task that left none
for index in "${!works[@]}"; do
  work=${works[$index]}
  label=${labels[$index]}
  if grep -q '^formal: [^ ]*: PASS ' "$work.verdict" 2>/dev/null; then
    passed=$((passed + 1))
    [ -z "${known[$label]:-}" ] || echo "formal: $label passes, so it can leave the known issues"
  elif [ -n "${known[$label]:-}" ]; then
    known_open=$((known_open + 1))
    echo "formal: $label: known issue, not counted: ${known[$label]}"
  else
    failed=$((failed + 1))
    [ -f "$work.verdict" ] || echo "formal: $(basename "$work"): no verdict"
  fi
done

echo "formal: $passed passed, $failed failed, $known_open known issues open"
[ $failed -eq 0 ]
