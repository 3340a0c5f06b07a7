#!/usr/bin/env bash
# usage: formal/run.sh [build folder]
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
out=$(mkdir -p "${1:-$here/../build/formal}" && cd "${1:-$here/../build/formal}" && pwd)
# The longest proof takes about 330 s alone, and the test and mutant lanes of make ci can double that
# even at their lowest priority, so each run gets 1,200 s before it counts as undecided.
limit=${FORMAL_TIMEOUT:-1200}

# name, sby file, task, and full proof, bounded proof or cover run
proofs=(
  "fifo_depth4 fifo.sby depth4 full"
  "fifo_depth3 fifo.sby depth3 full"
  "skid skid.sby - full"
  "merge_links2 merge.sby links2 full"
  "merge_links4 merge.sby links4 full"
  "merge_links4_reset merge.sby links4_reset full"
  "merge_join_links2 merge_join.sby links2 full"
  "merge_join_links4 merge_join.sby links4_bmc bounded"
  "merge_latest_links2 merge_latest.sby links2 full"
  "merge_latest_links4 merge_latest.sby links4 full"
  "merge_floor merge_floor.sby prove full"
  "hist_pending_depth2 hist_pending.sby depth2 full"
  "hist_pending_depth3 hist_pending.sby depth3 full"
  "hist_lines_pending2 hist_lines.sby pending2 full"
  "hist_lines_pending4 hist_lines.sby pending4 full"
  "reorder_entries2 reorder.sby entries2 full"
  "reorder_entries3 reorder.sby entries3 full"
  "dig_sort_depth2 dig_sort.sby depth2 full"
  "dig_sort_depth3 dig_sort.sby depth3 full"
  "dig_link_depth2 dig_link.sby depth2 full"
  "dig_cascade_fifo2 dig_cascade.sby fifo2 full"
  "dig_interp_div_cfd4 dig_interp_div.sby cfd4 full"
  "dig_interp_div_cfd4_ready dig_interp_div.sby cfd4_ready full"
  "dig_collect_channels2 dig_collect.sby channels2 full"
  "dig_collect_channels2_ready dig_collect.sby channels2_ready full"
  "dig_collect_channels5 dig_collect.sby channels5 full"
  "dig_queue dig_queue.sby prove full"
  "merge_links2_cover merge.sby links2_cover cover"
  "merge_join_links2_cover merge_join.sby links2_cover cover"
  "merge_floor_cover merge_floor.sby cover cover"
  "hist_pending_depth2_cover hist_pending.sby depth2_cover cover"
  "hist_lines_pending2_cover hist_lines.sby pending2_cover cover"
  "reorder_entries2_cover reorder.sby entries2_cover cover"
  "dig_sort_depth2_cover dig_sort.sby depth2_cover cover"
  "dig_link_depth2_cover dig_link.sby depth2_cover cover"
  "dig_cascade_fifo2_cover dig_cascade.sby fifo2_cover cover"
  "dig_interp_div_cfd4_cover dig_interp_div.sby cfd4_cover cover"
  "dig_collect_channels2_cover dig_collect.sby channels2_cover cover"
  "dig_queue_cover dig_queue.sby cover cover"
)

run_proof() {
  local name=$1 file=$2 task=$3
  local start=$SECONDS
  rm -rf "${out:?}/$name"
  (cd "$here" && timeout "$limit" sby -f -d "$out/$name" "$file" ${task/#-/}) \
    >"$out/$name.log" 2>&1
  echo $((SECONDS - start)) >"$out/$name.seconds"
}

export -f run_proof
export out here limit
printf '%s\n' "${proofs[@]}" | xargs -P "${FORMAL_JOBS:-$(nproc)}" -L 1 bash -c 'run_proof "$@"' _

failed=0
for proof in "${proofs[@]}"; do
  read -r name file task kind <<<"$proof"
  status=$(cat "$out/$name/status" 2>/dev/null | awk '{print $1}')
  seconds=$(cat "$out/$name.seconds")
  depth=""
  if [ "$kind" != full ]; then
    depth=", depth $(grep -o "^$task: depth [0-9]*" "$here/$file" | awk '{print $3}')"
  fi
  case "$status" in
    PASS) result=PASS ;;
    FAIL) result=FAIL ;;
    "") result="UNDECIDED (timeout after ${limit} s)" ;;
    *) result="UNDECIDED ($status)" ;;
  esac
  [ "$result" = PASS ] || failed=$((failed + 1))
  case "$kind" in
    full) echo "$name: $result, full proof, ${seconds} s" ;;
    cover) echo "$name: $result, every cover reached$depth, ${seconds} s" ;;
    *) echo "$name: $result, bounded$depth, ${seconds} s" ;;
  esac
done

echo "$failed of ${#proofs[@]} runs not passed"
[ "$failed" -eq 0 ]
