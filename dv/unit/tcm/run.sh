#!/bin/bash
# usage: run.sh <build dir>
set -u
build=${1:?usage: run.sh <build dir>}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$root"
. dv/unit/select.sh
select_init lint tcm0 tcm1 fold

status=0

# the shared include files declare constants that no single unit uses all of
if selected lint; then
  echo "tcm: lint"
  for id in 0 1; do
    for define in "" "+define+CW_NO_SPLIT"; do
      verilator --lint-only --quiet -Wall -Wno-UNUSEDPARAM $define -f rtl/tcm.f --top-module cw_tcm -GTCM_ID=$id ||
        status=1
    done
  done
fi

# rst_n is sampled by the checker's reset assertions, which is intended
for id in 0 1; do
  selected tcm$id || continue
  echo "tcm: build tcm$id"
  verilator --cc --exe --build --build-jobs "$(nproc)" -O2 --assert --public-flat-rw \
    --x-assign unique --x-initial unique -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
    -f rtl/tcm.f dv/sva/cw_tcm_chk.sv --top-module cw_tcm -GTCM_ID=$id \
    -CFLAGS "-O1 -std=c++17 -DTB_TCM_ID=$id" \
    -Mdir "$build/tcm$id" -o tb_tcm dv/unit/tcm/tb_tcm.cpp \
    > "$build/tcm$id.build.log" 2>&1 || { echo "tcm: build tcm$id failed, see $build/tcm$id.build.log"; status=1; continue; }
  for test in random order init init_reset reset_traffic ecc code wrong_address starve split_random split_bank \
    split_reset; do
    for seed in 1 2; do
      "$build/tcm$id/tb_tcm" --test=$test --seed=$seed > "$build/tcm$id.$test.$seed.log" 2>&1
      rc=$?
      tail -n 1 "$build/tcm$id.$test.$seed.log"
      if [ $rc -ne 0 ]; then
        grep -m 5 -E "ERROR|Assertion|failed" "$build/tcm$id.$test.$seed.log"
        status=1
      fi
    done
  done
done

# every address difference through the encoder and decoder
if selected fold; then
  echo "tcm: build fold"
  if verilator --cc --exe --build --build-jobs "$(nproc)" -Wall -Wno-UNUSEDPARAM -Irtl/include \
    --top-module cw_fold_harness dv/unit/tcm/cw_fold_harness.v rtl/common/cw_secded_enc.v rtl/common/cw_secded_dec.v dv/unit/tcm/tb_fold.cpp \
    -Mdir "$build/fold" -o tb_fold > "$build/fold.build.log" 2>&1; then
    "$build/fold/tb_fold" > "$build/fold.log" 2>&1 || status=1
    grep -E "^(ERROR|address|fold)" "$build/fold.log"
  else
    echo "tcm: build fold failed, see $build/fold.build.log"
    status=1
  fi
fi

exit $status
