#!/usr/bin/env bash
# Writes the file lists of the full and the min build from the tree.
set -euo pipefail
{
  echo "+incdir+rtl/include"
  echo "+incdir+rtl/common"
  ls rtl/common/macros/*.v rtl/common/*.v rtl/units/*.v | sort
  echo "rtl/pk_top.v"
} >rtl/pk_full.f
printf '%s\n' "-GNOTICE_EN=0" "-GSTAT_EN=0" "-GROGUE_EN=0" "-f rtl/pk_full.f" >rtl/pk_min.f
