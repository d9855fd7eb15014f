#!/bin/sh
# usage: run.sh check | variants
set -eu

here=$(cd "$(dirname "$0")" && pwd)
build=${BUILD:-$here/../build/model}
limit=${TIME_LIMIT:-300}
rumur=${RUMUR:-rumur}
cc=${CC:-cc}
failures=0

if ! command -v "$rumur" >/dev/null 2>&1; then
  echo "model: $rumur not found (Debian package rumur)"
  exit 1
fi
mkdir -p "$build"

# generate, compile and run one model, leaving its log in the build folder
verify() {
  name=$1
  source=$2
  "$rumur" --quiet --deadlock-detection stuttering --output "$build/$name.c" "$source"
  "$cc" -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  start=$(date +%s)
  set +e
  timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1
  status=$?
  set -e
  seconds=$(($(date +%s) - start))
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$build/$name.log" | tail -n 1)
}

check() {
  verify "$1" "$here/$1.m"
  if [ "$status" -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
    echo "$name: pass, ${states} states, ${seconds} s"
  elif [ "$status" -eq 124 ]; then
    echo "$name: FAIL, over the ${limit} s limit"
    failures=$((failures + 1))
  else
    echo "$name: FAIL, exit $status, see $build/$name.log"
    grep -E "failed|violated|deadlock|not hit|undefined" "$build/$name.log" | head -n 5
    failures=$((failures + 1))
  fi
}

# run a model with one constant changed and expect the given violation
variant() {
  label=$1
  model=$2
  constant=$3
  value=$4
  expected=$5
  sed "s/^\([[:space:]]*$constant:\).*;/\1 $value;/" "$here/$model.m" >"$build/$label.m"
  if ! grep -q "^[[:space:]]*$constant: $value;" "$build/$label.m"; then
    echo "$label: FAIL, constant $constant not found in $model.m"
    failures=$((failures + 1))
    return
  fi
  verify "$label" "$build/$label.m"
  if [ "$status" -eq 1 ] && grep -qF "$expected" "$build/$label.log"; then
    echo "$label: reproduced ($expected), ${states} states, ${seconds} s"
  else
    echo "$label: FAIL, expected \"$expected\", exit $status, see $build/$label.log"
    failures=$((failures + 1))
  fi
}

case ${1:-check} in
  check)
    check queue_protocol
    check cq_pipeline
    ;;
  variants)
    variant irq_on_issue queue_protocol IRQ_AFTER_ACK false "deadlock"
    variant sq_head_from_fetch queue_protocol SQ_HEAD_LANDED false \
      "reported sq head passes an entry whose fetch has not landed"
    variant no_write_bypass cq_pipeline WRITE_BYPASS false "entry written away from the tail"
    variant no_park_bypass cq_pipeline PARK_BYPASS false "entry posted out of acceptance order"
    variant drain_on_doorbell cq_pipeline DRAIN_CHECK 0 \
      'invariant "a parked cq with space has a drain on its way" failed'
    variant drain_without_forward cq_pipeline DRAIN_CHECK 1 \
      'invariant "a parked cq with space has a drain on its way" failed'
    variant drain_never_full cq_pipeline DRAIN_ABORT false "drained completion finds the cq full"
    variant sq_check_fetch cq_pipeline SQ_CHECK_HEAD 0 'invariant "fetch pointer between head and tail" failed'
    variant sq_check_stale_head cq_pipeline SQ_CHECK_HEAD 1 \
      'cover "tail doorbell accepted through the forwarded head" not hit'
    ;;
  *)
    echo "usage: $0 check | variants"
    exit 2
    ;;
esac

if [ "$failures" -ne 0 ]; then
  echo "model: $failures failed"
  exit 1
fi
