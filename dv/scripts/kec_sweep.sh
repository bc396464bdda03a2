#!/usr/bin/env bash
# Random sweep of the Keccak build: kec_sweep.sh HARNESS, seeds in KEC_SEEDS,
# SHA_SEEDS and ERR_SEEDS
set -u
harness=$1
out=${SWEEP_DIR:-build/kec_sweep}
mkdir -p "$out"
rm -f "$out"/*.status

# Column-major bursts are two beats, so with B hundreds of cycles after AW
# the 32 outstanding bursts carry well under the quarter beat a cycle that
# the tests' cycle budget assumes. The slow-B timings stretch the budget.
fields=(babybear koalabear goldilocks)
timings=("" "+r_delay=1:300 +b_delay=100:800 +w_ready=0.5 +budget_scale=4"
         "+r_delay=50:400 +b_delay=1:40 +w_ready=1 +ar_ready=0.3"
         "+r_delay=1:20 +b_delay=300:1000 +w_ready=0.9 +budget_scale=4")

# Layout, field, encoding and timing drawn from a hash of the seed
shape() {
  local h=$(( ($1 * 2654435761) & 0xffffffff ))
  local layout=row field=${fields[$(( (h >> 3) % 3 ))]} mont=
  (( (h >> 2) & 1 )) && layout=col
  [ "$field" != goldilocks ] && (( (h >> 5) & 1 )) && mont=+mont
  echo "+layout=$layout +field=$field $mont ${timings[$(( (h >> 7) % 4 ))]}"
}

jobs=()
hashes=(keccak sha3 both)
for seed in ${KEC_SEEDS:-}; do
  h=$(( ($seed * 2654435761) & 0xffffffff ))
  batches="+batch=1:20:600 +batch=1:20:600"
  (( (h >> 6) & 1 )) && batches="$batches +batch=1:20:600"
  jobs+=("accept_$seed +test=accept +seed=$seed +hash=${hashes[$(( h % 3 ))]} $batches $(shape "$seed") +tag=_sweep")
done
for seed in ${SHA_SEEDS:-}; do
  jobs+=("accept_sha_$seed +test=accept +seed=$seed +hash=sha256 +cont +batch=1:20:600 +batch=1:20:600 \
$(shape "$seed") +tag=_sweep_sha")
done
for seed in ${ERR_SEEDS:-}; do
  hash=keccak
  (( seed % 2 )) && hash=sha3
  jobs+=("errors_$seed +test=errors_random +seed=$seed +hash=$hash +rounds=10 +kinds=0,1,2,3,4,5,6,7,8,9 \
$(shape "$seed") +tag=_sweep")
done

# Runs go ${JOBS:-2} at a time, each with its log, status and run time
printf '%s\n' "${jobs[@]}" | xargs -r -P "${JOBS:-2}" -I{} sh -c '
  set -- $1
  name=$1; shift
  start=$(date +%s)
  "'"$harness"'" "$@" >"'"$out"'/$name.log" 2>&1
  echo "$? $(( $(date +%s) - start ))" >"'"$out"'/$name.status"' _ {}

passed=0
failed=0
for job in "${jobs[@]}"; do
  set -- $job
  name=$1; shift
  read -r status seconds < "$out/$name.status" 2>/dev/null || { status=missing; seconds=0; }
  if [ "$status" = 0 ]; then
    passed=$((passed + 1))
    echo "PASS $name ${seconds}s: $*"
  else
    failed=$((failed + 1))
    echo "FAIL $name ${seconds}s: $* (see $out/$name.log)"
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" = 0 ]
