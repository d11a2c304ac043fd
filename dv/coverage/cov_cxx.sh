#!/bin/sh
# The model's set-up code registers every coverage point in one huge function, on which gcc
# runs for over an hour at -O2, so it is compiled without optimization, and so is the
# precompiled header it includes, whose options must match. The evaluation files of the
# design take -O1, because gcc at -O2 ran for over half an hour on one of them in the large
# build, which it compiles in seconds at -O1. A unit testbench build (COV_CXX_UNIT set) keeps
# its options except on a file of over 2 MB, the bench's one huge evaluation function, on
# which gcc at -Os ran for over twenty minutes and at -O0 for half a minute. A file compiled
# at a level of its own reads the plain header, since the precompiled one was built at
# another. Verilator's run-time library takes -O3, because every assertion asks it once per
# evaluation whether assertions are on, and at -O2 that call took a tenth of a top-level run.
compiler=${COV_CXX_REAL:-c++}

plain_header() {
  level=$1
  shift
  for word in "$@"; do
    shift
    case $word in
      *__pch.h.fast) set -- "$@" "${word%.fast}" ;;
      *) set -- "$@" "$word" ;;
    esac
  done
  exec $compiler "$@" "$level"
}

for arg in "$@"; do
  case $arg in
    */verilated.cpp) exec $compiler "$@" -O3 ;;
  esac
  if [ -n "${COV_CXX_UNIT:-}" ]; then
    case $arg in
      *.cpp) [ -f "$arg" ] && [ "$(wc -c <"$arg")" -gt 2000000 ] && plain_header -O0 "$@" ;;
    esac
  else
    case $arg in
      *__Slow.cpp | *.slow.gch) exec $compiler "$@" -O0 ;;
      V*___024root__[0-9]*.cpp) plain_header -O1 "$@" ;;
    esac
  fi
done
exec $compiler "$@"
