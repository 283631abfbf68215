#!/bin/sh
# Build and run the Murphi models; any error or an unfinished run fails.
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${MODEL_BUILD:-$root/build/model}
limit=${MODEL_TIMEOUT:-300}
mkdir -p "$out"

status=0

# run NAME MODEL RUMUR_FLAGS SED_EXPR...
run() {
  name=$1
  model=$2
  flags=$3
  shift 3
  sed "$@" "$here/$model" > "$out/$name.m"
  rumur $flags ${MODEL_THREADS:+--threads "$MODEL_THREADS"} "$out/$name.m" -o "$out/$name.c"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  if timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1 \
      && grep -q "No error found" "$out/$name.log"; then
    result=pass
  else
    result=FAIL
    status=1
  fi
  states=$(grep -E "^[[:space:]]*[0-9]+ states" "$out/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//')
  printf '%-24s %-4s %s\n' "$name" "$result" "${states:-no count}"
}

run protocol            flow_protocol.m "" -e ''
# With the merge and the sweep's retire writes, two write-back slots and two
# DRAM ways each ran past the limit with two MSHRs, so these runs have one.
run protocol_wb2        flow_protocol.m "" -e 's/^  WB_SLOTS: 1;/  WB_SLOTS: 2;/' -e 's/^  MSHRS: 2;/  MSHRS: 1;/'
run protocol_ways2      flow_protocol.m "" -e 's/^  DWAYS: 1;/  DWAYS: 2;/' -e 's/^  SWEEP: true;/  SWEEP: false;/' -e 's/^  MSHRS: 2;/  MSHRS: 1;/'
# Two ways with the sweep on ran past the limit at the default size, so this
# run has one bucket (three flows in it) and one MSHR.
run protocol_sweep2     flow_protocol.m "" -e 's/^  DWAYS: 1;/  DWAYS: 2;/' -e 's/^  BUCKETS: 2;/  BUCKETS: 1;/' -e 's/^  MSHRS: 2;/  MSHRS: 1;/'
run pipeline_holds      flow_pipeline.m "--deadlock-detection off" -e 's/^  RESETS: true;/  RESETS: false;/'
# The liveness proof of this run takes far past the time limit, so it is
# checked for safety only; the holds run covers progress.
run pipeline_resets     flow_pipeline.m "--deadlock-detection off" -e 's/^  HOLDS: true;/  HOLDS: false;/' -e '/^liveness/,$d'

exit $status
