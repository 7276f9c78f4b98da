#!/usr/bin/env bash
# Runs every SymbiYosys task of formal/ and prints one line per property group.
# Usage: formal/run.sh <build dir> [timeout seconds per task] [parallel tasks]
set -u

out=${1:-build/formal}
limit=${2:-600}
jobs=${3:-$(nproc)}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
status=0

run_task() {
    local sby=$1 name=$2 task=$3
    local dir="$out/${name}_${task}"
    rm -rf "$dir"
    start=$(date +%s)
    (cd "$here" && timeout "$limit" python3 cpu_time.py "$dir.cpu" \
      sby -f "$sby" "$task" -d "$dir" > "$dir.log" 2>&1)
    rc=$?
    secs=$(( $(date +%s) - start ))
    cpu=$(awk 'NF == 2 && $1 ~ /^[0-9.]+$/ {printf "%d", $1 + $2}' "$dir.cpu" 2>/dev/null)
    result=$(cat "$dir/status" 2>/dev/null | awk '{print $1}')
    engine=$(grep -o 'engine_0 ([^)]*)' "$dir.log" | head -n 1 | sed 's/engine_0 (\(.*\))/\1/')
    mode=$(awk -v t="$task" '
      /^\[options\]/ {on = 1; next} /^\[/ {on = 0}
      on && ($1 == "mode" || $1 == t ":") {for (i = 1; i <= NF; i++) if ($i == "mode") print $(i + 1)}' "$sby" | tail -n 1)
    task_depth=$(awk -v t="$task" '
      /^\[options\]/ {on = 1; next} /^\[/ {on = 0}
      on {for (i = 1; i <= NF; i++) if ($i == "depth" && (i == 1 || $1 == t ":")) print $(i + 1)}' "$sby" | tail -n 1)
    if [ "$rc" -eq 124 ]; then
      line="FAILED (timed out after ${limit} s)"
    elif [ "$result" = PASS ] && [ "$mode" = prove ]; then
      if grep -q 'k-induction' "$dir.log"; then
        line="proved (k-induction, $engine, depth $task_depth)"
      else
        line="proved ($engine)"
      fi
    elif [ "$result" = PASS ] && [ "$mode" = cover ]; then
      line="covered within depth $task_depth ($engine)"
    elif [ "$result" = PASS ] && [ "$mode" = bmc ]; then
      line="bounded, depth $task_depth ($engine)"
    else
      line="FAILED (${result:-no status}, see $dir.log)"
    fi
    printf '%-28s %-60s %5d s %6s s cpu\n' "$name:$task" "$line" "$secs" "${cpu:-?}" > "$dir.result"
}

# Tasks run side by side, and their lines are printed in file order. A task tagged manual in
# its [tasks] line is listed as left out and not run.
results=()
ran=()
begin=$(date +%s)
for sby in "$here"/*.sby; do
  name=$(basename "$sby" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby" | grep -v '^\[' | awk 'NF {print $1}')
  manual=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby" | grep -v '^\[' | awk 'NF > 1 {for (i = 2; i <= NF; i++) if ($i == "manual") print $1}')
  for task in $tasks; do
    if printf '%s\n' $manual | grep -qx "$task"; then
      printf '%-28s %-60s\n' "$name:$task" "left out (manual task, not run)" > "$out/${name}_${task}.result"
      results+=("$out/${name}_${task}.result")
      continue
    fi
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    rm -f "$out/${name}_${task}.result" "$out/${name}_${task}.cpu"
    run_task "$sby" "$name" "$task" &
    results+=("$out/${name}_${task}.result")
    ran+=("$out/${name}_${task}.result")
  done
done
wait

for result in "${results[@]}"; do
  if [ -s "$result" ]; then
    cat "$result"
    grep -q 'FAILED' "$result" && status=1
  else
    echo "$(basename "$result" .result) FAILED (no result)"
    status=1
  fi
done

total=$(for result in "${ran[@]}"; do cat "${result%.result}.cpu" 2>/dev/null; done | awk 'NF == 2 && $1 ~ /^[0-9.]+$/ {t += $1 + $2} END {printf "%d", t}')
echo "formal: $(( $(date +%s) - begin )) s wall, ${total:-?} s cpu, $jobs tasks at once"
exit $status
