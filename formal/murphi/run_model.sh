#!/bin/sh
# Build and run the slot ownership model and its single-fault variants
set -u
src_dir=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/model}
mkdir -p "$build"
failed=0

# Run one model file, expecting either no error or the given message
run() {
  name=$1
  file=$2
  expect=$3
  echo "model $name: generating verifier"
  if ! rumur "$file" -o "$build/$name.c" > "$build/$name.gen.log" 2>&1; then
    echo "model $name: FAIL (rumur did not generate, see $build/$name.gen.log)"
    failed=$((failed + 1))
    return
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.cc.log" 2>&1; then
    echo "model $name: FAIL (C compile, see $build/$name.cc.log)"
    failed=$((failed + 1))
    return
  fi
  echo "model $name: checking"
  threads=1
  [ "$expect" = "none" ] && threads=2
  timeout 280 "$build/$name" --threads $threads > "$build/$name.log" 2>&1
  status=$?
  states=$(grep 'states,' "$build/$name.log" | sed 's/^[[:space:]]*//')
  if [ "$expect" = "none" ]; then
    if [ $status -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
      echo "model $name: PASS ($states)"
    else
      echo "model $name: FAIL (exit $status, see $build/$name.log)"
      failed=$((failed + 1))
    fi
  else
    if grep -q 'error(s) found' "$build/$name.log" && grep -Eq "$expect" "$build/$name.log"; then
      echo "model $name: PASS (counterexample found as expected: $expect)"
    else
      echo "model $name: FAIL (expected the counterexample '$expect', exit $status, see $build/$name.log)"
      failed=$((failed + 1))
    fi
  fi
}

# Derive a variant with the named switches turned off
variant() {
  name=$1
  shift
  cp "$src_dir/slots.m" "$build/$name.m"
  for switch in "$@"; do
    sed -i "s/^  $switch: true;/  $switch: false;/" "$build/$name.m"
  done
}

run slots "$src_dir/slots.m" none

# Either stale-job symptom can be reached first, depending on the search order
variant no_engine_drain DRAIN_WAITS_DOPPLER CHECK_STALE_JOBS
run no_engine_drain "$build/no_engine_drain.m" "tile read before its range data was acknowledged|write-back into a region without range data"
variant outstanding_only DRAIN_WAITS_ENGINES CHECK_STALE_JOBS
run outstanding_only "$build/outstanding_only.m" "written for a slot that is not filling"
variant marker_unfenced MARKER_NEEDS_FENCE
run marker_unfenced "$build/marker_unfenced.m" "frame done that the slot does not expect"
variant range_tag_oldest RANGE_TAG_BY_COUNT
run range_tag_oldest "$build/range_tag_oldest.m" "range dispatch tag differs from the channel-chirp"
variant count_by_tag COUNT_CLEARED_ON_EPOCH
run count_by_tag "$build/count_by_tag.m" "tile read before its range data was acknowledged"
variant any_slot_order OLDER_FIRST
run any_slot_order "$build/any_slot_order.m" "NCI rows out of frame order"

if [ $failed -ne 0 ]; then
  echo "model: $failed run(s) failed"
  exit 1
fi
echo "model: all runs passed"
