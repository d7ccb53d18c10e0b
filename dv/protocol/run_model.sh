#!/usr/bin/env bash
# Murphi model check
set -u

usage() {
    echo "usage: $0 MODEL.m [CONSTANT=VALUE ...]" >&2
    exit 2
}

[ $# -ge 1 ] || usage
model=$1
shift
name=${MODEL_NAME:-$(basename "$model" .m)}
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-1}

fail() {
    echo "[$name] FAIL: $*"
    exit 1
}

# Check the tools and the model
[ -f "$model" ] || fail "model file $model not found"
for tool in rumur gcc timeout stdbuf; do
    command -v "$tool" >/dev/null 2>&1 || fail "$tool not found (install the rumur package and gcc)"
done

# Build outside the source folder
if [ -n "${MODEL_BUILD_DIR:-}" ]; then
    build=$MODEL_BUILD_DIR/$name
    mkdir -p "$build" || fail "cannot create $build"
else
    build=$(mktemp -d "${TMPDIR:-/tmp}/lt_model.XXXXXX") || fail "cannot create a build folder"
    trap 'rm -rf "$build"' EXIT
fi

echo "[$name] model $model"
echo "[$name] build folder $build"

# Apply constant overrides to a copy of the model
source=$model
if [ $# -gt 0 ]; then
    source=$build/$name.m
    cp "$model" "$source" || fail "cannot copy the model"
    for setting in "$@"; do
        constant=${setting%%=*}
        value=${setting#*=}
        [ "$constant" != "$setting" ] && [ -n "$value" ] || fail "override $setting is not CONSTANT=VALUE"
        grep -q "^  $constant: .*;" "$source" || fail "constant $constant not found in $model"
        sed -i "s/^  $constant: .*;/  $constant: $value;/" "$source"
        echo "[$name] constant $constant set to $value"
    done
fi

# Generate the verifier
echo "[$name] generating verifier with rumur ($(rumur --version 2>&1 | head -n 1))"
rumur --threads "$threads" --colour off --pack-state off --output "$build/$name.c" "$source" \
    >"$build/rumur.log" 2>&1 || { cat "$build/rumur.log"; fail "rumur could not translate the model"; }

# Compile it
echo "[$name] compiling verifier"
gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
    >"$build/gcc.log" 2>&1 || { cat "$build/gcc.log"; fail "verifier did not compile"; }

# Run it under the time limit
echo "[$name] checking (limit ${limit} s, ${threads} threads)"
start=$(date +%s)
timeout "$limit" stdbuf -oL "$build/$name" >"$build/check.log" 2>&1 &
checker=$!
ticks=0
while kill -0 "$checker" 2>/dev/null; do
    sleep 1
    ticks=$((ticks + 1))
    if [ $((ticks % 10)) -eq 0 ]; then
        line=$(grep -E "states explored|liveness constraints" "$build/check.log" | tail -n 1)
        line=${line#*:}
        [ -n "$line" ] && echo "[$name] ${ticks} s: ${line#"${line%%[![:space:]]*}"}"
    fi
done
wait "$checker"
status=$?
seconds=$(( $(date +%s) - start ))

states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$build/check.log" | tail -n 1)
[ -n "$states" ] || states=$(sed -n 's/.* \([0-9][0-9]*\) states explored.*/at least \1/p' "$build/check.log" | tail -n 1)
[ -n "$states" ] || states=unknown
rules=$(sed -n 's/^[[:space:]]*[0-9][0-9]* states, \([0-9][0-9]*\) rules fired.*/\1/p' "$build/check.log" | tail -n 1)
[ -n "$rules" ] || rules=unknown

if [ "$status" -eq 124 ]; then
    fail "time limit of ${limit} s reached after ${states} states"
fi
if [ "$status" -ne 0 ]; then
    cat "$build/check.log"
    cause=$(grep -A2 "error trace for the error" "$build/check.log" | sed -n 3p | sed 's/^[[:space:]]*//')
    [ -n "$cause" ] && echo "[$name] cause: $cause"
    fail "checker reported an error (exit $status) after ${states} states and ${rules} rules fired in ${seconds} s"
fi
grep -q "No error found" "$build/check.log" || fail "checker output has no result line"

echo "[$name] PASS: ${states} states, ${rules} rules fired in ${seconds} s"
