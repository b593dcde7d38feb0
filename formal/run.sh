#!/usr/bin/env bash
# Run every SymbiYosys proof and print one status line each
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${FORMAL_BUILD:-$root/build/formal}
limit=${FORMAL_TIMEOUT:-1200}
jobs=${FORMAL_JOBS:-3}

# folder, sby file, task and an optional time limit of each proof
proofs=(
  "fifo_order fifo_order prove"
  "fifo_order fifo_order skew"
  "fifo_order fifo_order free"
  "fifo_order fifo_order cover"
  "trk_sched trk_sched prove"
  "trk_sched trk_sched bound"
  "trk_sched trk_sched cover"
  "jobq_end jobq_end prove"
  "jobq_end jobq_end bound"
  "jobq_end jobq_end core_bound"
  "jobq_end jobq_end cover"
  "jobq_end jobq_end core_cover"
  "meas_epoch meas_epoch latch"
  "meas_epoch meas_epoch latch_cover"
  "meas_epoch meas_epoch trk"
  "meas_epoch meas_epoch trk_cover"
  "nco_epoch nco_epoch prove"
  "nco_epoch nco_epoch e1"
  "nco_epoch nco_epoch e1_cover"
  "req_ack req_ack prove"
  "req_ack req_ack cover"
  "det_pass det_pass prove"
  "det_pass det_pass bmc"
  "det_pass det_pass cover"
)

# Proofs too long for CI, run only with FORMAL_EXTRA=1
if [ "${FORMAL_EXTRA:-0}" = 1 ]; then
  proofs+=(
    "fifo_order fifo_order prove_free 3000"
  )
fi

# Optional selection by folder or by folder_task
if [ $# -gt 0 ]; then
  wanted=("$@")
  selected=()
  for entry in "${proofs[@]}"; do
    read -r folder _ task _ <<<"$entry"
    for want in "${wanted[@]}"; do
      if [ "$want" = "$folder" ] || [ "$want" = "${folder}_${task}" ]; then selected+=("$entry"); fi
    done
  done
  if [ ${#selected[@]} -eq 0 ]; then
    echo "no proof matches: $*"
    exit 1
  fi
  proofs=("${selected[@]}")
fi

mkdir -p "$build"

# One proof. A missing proof, a tool error and a time-out all count as failures.
# The CPU time is that of the proof's own processes, solvers included.
run_one() {
  local folder=$1 file=$2 task=$3 proof_limit=${4:-$limit}
  local name=${folder}_${task}
  local sby_file=$root/formal/$folder/$file.sby
  local work=$build/$name
  local log=$build/$name.log
  local start status rc cpu=0
  local TIMEFORMAT='%U %S'
  start=$(date +%s)
  if [ ! -f "$sby_file" ]; then
    status="MISSING"
  else
    rm -rf "$work" "$log"
    { time (cd "$root/formal/$folder" && timeout "$proof_limit" sby -f "$file.sby" "$task" -d "$work" >"$log" 2>&1); } 2>"$build/$name.cpu"
    rc=$?
    cpu=$(awk 'NF == 2 {printf "%d", $1 + $2 + 0.5}' "$build/$name.cpu")
    [ -n "$cpu" ] || cpu=0
    if [ $rc -eq 124 ]; then
      status="TIMEOUT"
    else
      status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$log" | tail -n 1)
      [ -n "$status" ] || status="ERROR"
    fi
  fi
  echo "$status $(($(date +%s) - start)) $cpu" >"$build/$name.status"
}

for entry in "${proofs[@]}"; do
  read -r folder file task proof_limit <<<"$entry"
  rm -f "$build/${folder}_${task}.status"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$folder" "$file" "$task" "$proof_limit" &
done
wait

# Proofs listed in dv/known_failures.txt fail without failing the run
known=" $(sed -e 's/#.*//' "$root/dv/known_failures.txt" 2>/dev/null | awk 'NF {print $1}' | tr '\n' ' ') "

failed=0
passed=0
known_failed=0
total_cpu=0
for entry in "${proofs[@]}"; do
  read -r folder _ task _ <<<"$entry"
  name=${folder}_${task}
  status="ERROR"
  secs=0
  cpu=0
  [ -f "$build/$name.status" ] && read -r status secs cpu <"$build/$name.status"
  total_cpu=$((total_cpu + ${cpu:-0}))
  if [ "$status" = "PASS" ]; then
    passed=$((passed + 1))
    tag=PASS
  elif [[ "$known" == *" $name "* ]]; then
    known_failed=$((known_failed + 1))
    tag=KNOWN
  else
    failed=$((failed + 1))
    tag=FAIL
  fi
  printf '%-5s %-24s %-8s %5d s %6d CPU s\n' "$tag" "$name" "$status" "$secs" "${cpu:-0}"
done

[ $known_failed -eq 0 ] || echo "$known_failed known failures listed in dv/known_failures.txt"
echo "$passed passed, $failed failed, $total_cpu CPU s in all"
[ $failed -eq 0 ]
