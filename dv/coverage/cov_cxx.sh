#!/bin/sh
# The model's set-up code registers every coverage point in one huge function, on which gcc
# runs for over an hour at -O2, so it is compiled without optimization, and so is the
# precompiled header it includes, whose options must match.
compiler=${COV_CXX_REAL:-c++}
for arg in "$@"; do
  case $arg in
    *__Slow.cpp | *.slow.gch) exec $compiler "$@" -O0 ;;
  esac
done
exec $compiler "$@"
