#!/bin/bash
# The mutant lines as drawn once (RTL of commit f8c893c): 15 control and 15 datapath lines by
# shuf from the candidates, the random stream seeded with 20261219.
set -euo pipefail
cd "$(dirname "$0")/../.."
seeded() { openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -md sha256 < /dev/zero 2> /dev/null; }
dv/mutants/candidates.sh > /tmp/km_mutant_candidates.$$
for kind in control data; do
  awk -F'\t' -v k=$kind '$2 == k' /tmp/km_mutant_candidates.$$ |
    shuf -n 15 --random-source=<(seeded 20261219)
done
rm -f /tmp/km_mutant_candidates.$$
