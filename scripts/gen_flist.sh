#!/usr/bin/env bash
# Writes the file lists of the full and the min build from the tree.
set -euo pipefail
for build in full min; do
  {
    echo "+incdir+rtl/include"
    if [ "$build" = min ]; then
      echo "-GNOTICE_EN=0"
      echo "-GSTAT_EN=0"
      echo "-GROGUE_EN=0"
    fi
    ls rtl/common/macros/*.v rtl/common/*.v rtl/units/*.v | sort
    echo "rtl/pk_top.v"
  } >"rtl/pk_$build.f"
done
