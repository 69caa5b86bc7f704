# task runner and summary shared by the proof scripts of both blocks; the caller sets root,
# out, limit, tasks, jobs, sby_file and the title array, and passes the summary's total label

# each task's wall seconds and CPU seconds (user and system of sby and its solvers) are kept
# for the summary
run_task() {
  local task=$1 started TIMEFORMAT='%U %S'
  started=$(date +%s)
  rm -f "$out/$task.seconds" "$out/$task.cpu"
  { time timeout -k 30 "$limit" sby -f -d "$out/$task" "$sby_file" "$task" \
      >"$out/$task.log" 2>&1; } 2>"$out/$task.times" || true
  echo $(($(date +%s) - started)) >"$out/$task.seconds"
  awk '{printf "%d\n", $1 + $2 + 0.5}' "$out/$task.times" >"$out/$task.cpu"
}

# the tasks start in list order, at most one per job at a time, and the summary exits non-zero
# unless every task passed
run_tasks() {
  local label=$1 task work seconds cpu status engine mode bound depth skip line trace total
  local failed=0 report=()
  for task in $tasks; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n || true
    done
    run_task "$task" &
  done
  wait

  for task in $tasks; do
    work=$out/$task
    seconds=$(cat "$out/$task.seconds" 2>/dev/null || echo "?")
    cpu=$(cat "$out/$task.cpu" 2>/dev/null || echo "?")

    # only a PASS in the status file counts; a missing file is a time-out or a crash
    status=UNDECIDED
    if [ -f "$work/status" ]; then
      case $(awk '{print $1; exit}' "$work/status") in
        PASS) status=PASS ;;
        FAIL) status=FAIL ;;
        ERROR) status=ERROR ;;
        *) status=UNDECIDED ;;
      esac
    elif [ "$seconds" != "?" ] && [ "$seconds" -ge "$limit" ]; then
      status=TIMEOUT
    fi

    engine=unknown
    mode=unknown
    bound=unknown
    if [ -f "$work/config.sby" ]; then
      engine=$(awk '/^\[engines\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print; exit}' \
        "$work/config.sby")
      mode=$(awk '$1 == "mode" {print $2; exit}' "$work/config.sby")
      depth=$(awk '$1 == "depth" {print $2; exit}' "$work/config.sby")
      skip=$(awk '$1 == "skip" {print $2; exit}' "$work/config.sby")
      case $mode in
        prove) bound="k=${depth:-20}" ;;
        cover) bound="depth ${depth:-20}" ;;
        *) bound="bounded ${depth:-20}${skip:+ from $skip}" ;;
      esac
    fi

    line=$(printf '%-26s %-9s %-18s %-6s %-18s %6ss wall %6ss CPU' "${title[$task]:-$task}" \
      "$status" "$engine" "$mode" "$bound" "$seconds" "$cpu")
    if [ "$status" != PASS ]; then
      trace=$(find "$work" -name 'trace*.vcd' 2>/dev/null | head -n 1 || true)
      line="$line ${trace:-see $out/$task.log}"
    fi
    report+=("$line")
    [ "$status" = PASS ] || failed=1
  done

  total=0
  for task in $tasks; do
    total=$((total + $(cat "$out/$task.cpu" 2>/dev/null || echo 0)))
  done
  report+=("total CPU of ${label}: ${total}s")

  printf '%s\n' "${report[@]}" | tee "$out/summary.txt"
  return "$failed"
}
