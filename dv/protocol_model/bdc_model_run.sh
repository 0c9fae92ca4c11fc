#!/bin/sh
# usage: bdc_model_run.sh MODEL CHANGES BOUND EXPECT
# CHANGES is CONSTANT=VALUE[,CONSTANT=VALUE] or -, EXPECT is "pass" or a pattern
# of the error the checker must report
set -u

name=$1
changes=$2
bound=$3
expect=$4

: "${MODEL_DIR:=dv/protocol_model}"
: "${MODEL_BUILD:=build/model}"
: "${MODEL_CC:=gcc}"
: "${MODEL_CFLAGS:=-std=c11 -O2 -mcx16}"
: "${MODEL_LIMIT:=300}"
: "${RUMUR:=rumur}"

base=$MODEL_BUILD/$name
if [ "$changes" != "-" ]; then
  base=$base.$(echo "$changes" | tr ',=' '._')
fi
mkdir -p "$MODEL_BUILD"
cp "$MODEL_DIR/$name.m" "$base.m"

for change in $(echo "$changes" | tr ',' ' '); do
  [ "$change" = "-" ] && continue
  constant=${change%%=*}
  value=${change#*=}
  sed -i "s/^  $constant: [0-9]*;/  $constant: $value;/" "$base.m"
  if ! grep -q "^  $constant: $value;" "$base.m"; then
    echo "$name $changes: FAIL, no constant $constant"
    exit 1
  fi
done

if ! "$RUMUR" --quiet --deadlock-detection stuck --bound "$bound" --output "$base.c" "$base.m" ||
   ! $MODEL_CC $MODEL_CFLAGS -o "$base" "$base.c" -lpthread; then
  echo "$name $changes: FAIL, checker not built"
  exit 1
fi

start=$(date +%s)
status=0
timeout "$MODEL_LIMIT" "$base" > "$base.log" 2>&1 || status=$?
end=$(date +%s)
explored=$(grep -E 'states, .* rules fired' "$base.log" | sed 's/^[[:space:]]*//')

if [ "$expect" = "pass" ]; then
  if [ $status -eq 0 ] && grep -q 'No error found' "$base.log"; then
    echo "$name $changes bound $bound: pass in $((end - start)) s, $explored"
    exit 0
  fi
  echo "$name $changes bound $bound: FAIL, exit $status after $((end - start)) s, see $base.log"
  exit 1
fi

if [ $status -eq 1 ] && grep -A2 'error trace for the error' "$base.log" | grep -Eq "$expect"; then
  echo "$name $changes: counterexample found ($expect), $explored"
  exit 0
fi
echo "$name $changes: FAIL, exit $status, expected $expect, see $base.log"
exit 1
