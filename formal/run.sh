#!/usr/bin/env bash
# Run every SymbiYosys proof and print one status line each
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${FORMAL_BUILD:-$root/build/formal}
limit=${FORMAL_TIMEOUT:-300}

# folder, sby file and task of each proof
proofs=(
  "fifo_order fifo_order prove"
  "fifo_order fifo_order bmc"
  "trk_sched trk_sched prove"
  "trk_sched trk_sched bmc"
  "trk_sched trk_sched bound"
  "jobq_end jobq_end prove"
  "jobq_end jobq_end cover"
  "jobq_end jobq_end bound"
  "meas_epoch meas_epoch prove"
  "nco_epoch nco_epoch prove"
)

# Optional selection by folder or by folder_task
if [ $# -gt 0 ]; then
  wanted=("$@")
  selected=()
  for entry in "${proofs[@]}"; do
    read -r folder _ task <<<"$entry"
    for want in "${wanted[@]}"; do
      if [ "$want" = "$folder" ] || [ "$want" = "${folder}_${task}" ]; then selected+=("$entry"); fi
    done
  done
  proofs=("${selected[@]}")
fi

mkdir -p "$build"
failed=0
passed=0

for entry in "${proofs[@]}"; do
  read -r folder file task <<<"$entry"
  name=${folder}_${task}
  sby_file=$root/formal/$folder/$file.sby
  work=$build/$name
  log=$build/$name.log
  start=$(date +%s)

  # A missing proof, a tool error and a time-out all count as failures
  if [ ! -f "$sby_file" ]; then
    status="MISSING"
  else
    rm -rf "$work"
    (cd "$root/formal/$folder" && timeout "$limit" sby -f "$file.sby" "$task" -d "$work") >"$log" 2>&1
    rc=$?
    if [ $rc -eq 124 ]; then
      status="TIMEOUT"
    else
      status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$log" | tail -n 1)
      [ -n "$status" ] || status="ERROR"
    fi
  fi

  secs=$(( $(date +%s) - start ))
  if [ "$status" = "PASS" ]; then
    passed=$((passed + 1))
    tag=PASS
  else
    failed=$((failed + 1))
    tag=FAIL
  fi
  printf '%-5s %-22s %-8s %5d s\n' "$tag" "$name" "$status" "$secs"
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
