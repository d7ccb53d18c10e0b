#!/usr/bin/env bash
# Testbench simulator wrapper: build DIR ARGS... | run DIR TEST SEED for the top level,
# unit-build DIR TOP ARGS... | unit-run DIR for a unit testbench
set -u
mode=$1
dir=$2
shift 2
command -v poppy > /dev/null 2>&1 || { echo "ERROR poppy not installed"; exit 1; }
case "$mode" in
  build)
    mkdir -p "$dir"
    printf '%s\n' "$@" > "$dir/args"
    poppy sim --lint-only --build-threads 2 --cache "$dir/cache" "$@" --top lt_tb
    ;;
  run)
    test=$1
    seed=$2
    mapfile -t args < "$dir/args"
    poppy sim --build-threads 2 --threads 1 --cache "$dir/cache" "${args[@]}" --top lt_tb --seed "$seed" \
      -initreg random:"$seed" +TEST="$test" +SEED="$seed"
    ;;
  unit-build)
    top=$1
    shift
    mkdir -p "$dir"
    printf '%s\n' "$@" > "$dir/args"
    echo "$top" > "$dir/top"
    poppy sim --lint-only --build-threads 2 --cache "$dir/cache" "$@" --top "$top"
    ;;
  unit-run)
    mapfile -t args < "$dir/args"
    top=$(cat "$dir/top")
    poppy sim --build-threads 2 --threads 1 --cache "$dir/cache" "${args[@]}" --top "$top" --seed 1
    ;;
  *)
    echo "ERROR unknown mode $mode"
    exit 1
    ;;
esac
