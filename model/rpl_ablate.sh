#!/bin/sh
# Takes each protection rule out of a copy of the replay model and checks
# that the copy fails as listed.
#
# Usage: sh rpl_ablate.sh [build folder], run from model/.
#
# A row names the rule, the edits that take it out (a constant of rpl.m and
# the value the copy gets) and the outcome expected of the copy. "fail"
# rows must find an error, an invariant or liveness violation or a stuck
# state. "pass" rows are rules whose only job is a recovery bound, which
# the untimed model can't measure, so the copy is expected to pass and a
# failure there means the model has changed. The replay timer is one of
# them: while a DATA flit is unacknowledged its credit is out too, and the
# ACK flit that carries the refresh request also carries SEQ, so the
# refresh finds a lost tail and lost ACKs later than the replay timer but
# just as surely. The last three rows are variants with every rule on that
# must pass: a second silent loss, and B sending a payload too.

BUILD=${1:-../build/rpl_ablate}
LIMIT=300
RUMUR=${RUMUR:-rumur}

cases="
seen SEEN_FLAG=false fail
flush FLUSH_ONLY_UNSEEN=false fail
answer ANSWER_SEEN=false fail
nak_unseen NAK_UNSEEN=false pass
idle_ack IDLE_ACK=false pass
replay_timer REPLAY_TIMER=false pass
linkup LINKUP_REPLAY=false pass
retry_clear RETRY_CLEAR=false pass
retrain_once RETRAIN_ONCE=false fail
refresh REFRESH=false fail
coalesce COALESCE=false pass
nak_timer NAK_TIMER_STOPS=false fail
reset_alone RESETS_ALONE=1 fail
two_losses LOSSES=2 pass
both_ways_loss PAY_A=2,PAY_B=1,DOWNS=0,RESETS=0 pass
both_ways_reset PAY_A=2,PAY_B=1,DOWNS=0,LOSSES=0 pass
"

mkdir -p "$BUILD" || exit 1
status=0

echo "$cases" | while read -r name edits expect; do
  [ -n "$name" ] || continue
  copy=$BUILD/rpl_$name
  cp rpl.m "$copy.m"

  # each edit must hit exactly one line
  for edit in $(echo "$edits" | tr , ' '); do
    const=${edit%%=*}
    value=${edit#*=}
    if [ "$(grep -c "^  $const: " "$copy.m")" != 1 ]; then
      echo "$name: FAIL, no single line for $const in rpl.m"
      exit 1
    fi
    sed -i "s/^  $const: .*;/  $const: $value;/" "$copy.m"
  done

  if ! $RUMUR --deadlock-detection stuck --output "$copy.c" "$copy.m" > "$copy.rumur" 2>&1 \
     || ! gcc -O2 -mcx16 -o "$copy.bin" "$copy.c" -lpthread; then
    echo "$name: FAIL, copy does not build"
    exit 1
  fi

  timeout $LIMIT "$copy.bin" > "$copy.log" 2>&1
  rc=$?
  if [ $rc = 124 ]; then
    echo "$name: FAIL, past $LIMIT s, see $copy.log"
    exit 1
  fi

  states=$(grep -A2 'State Space Explored' "$copy.log" | tail -1 | sed 's/^[[:space:]]*//')
  if grep -q "No error found" "$copy.log"; then
    got=pass
    why="no error"
  else
    got=fail
    why=$(grep -m1 -A2 "error trace for the error\|violated" "$copy.log" \
          | grep -v "^$\|error trace for" | head -1 | sed 's/^[[:space:]]*//')
    [ -n "$why" ] || why="no message found in the log"
  fi

  if [ "$got" = "$expect" ]; then
    echo "$name ($edits): $got as expected ($why; $states)"
  else
    echo "$name ($edits): FAIL, expected $expect, got $got ($why), see $copy.log"
    exit 1
  fi
done || status=1

exit $status
