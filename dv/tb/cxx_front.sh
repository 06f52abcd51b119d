#!/usr/bin/env bash
# Usage: cxx_front.sh <compiler> <arguments>

# A generated file that holds only initial processes of the tests is compiled
# without optimization. Those processes run once, and their files compile three
# times faster. Every other file keeps the fast-path flags.

# SOURCE FILE
source=""
for arg in "$@"; do
  case "$arg" in *.cpp) source=$arg ;; esac
done

# INITIAL PROCESSES ONLY
cold=0
if [ -n "$source" ] && [ -f "$source" ]; then
  cold=$(awk '
    /^[A-Za-z].*\) \{$/ {
      defined++
      if ($0 ~ /^VlCoroutine [A-Za-z0-9_]*___eval_initial__TOP__Vtiming__[0-9_]*\(/) initial++
    }
    END { print (defined > 0 && initial == defined) ? 1 : 0 }' "$source")
fi

command=()
for arg in "$@"; do
  if [ "$cold" = 1 ]; then
    case "$arg" in
      -O*) continue ;;
      # The header itself, since the precompiled ones are built with other
      # flags, or later.
      *__pch.h.fast) arg=${arg%.fast} ;;
    esac
  fi
  command+=("$arg")
done

if command -v ccache >/dev/null; then
  exec ccache "${command[@]}"
fi
exec "${command[@]}"
