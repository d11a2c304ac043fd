#!/bin/sh
# The model's set-up code registers every coverage point in one huge function, on which gcc
# runs for over an hour at -O2, so it is compiled without optimization, and so is the
# precompiled header it includes, whose options must match. The evaluation files of the
# design take -O1, because gcc at -O2 ran for over half an hour on one of them in the large
# build, which it compiles in seconds at -O1. They read the plain header then, since the
# precompiled one was built at -O2.
compiler=${COV_CXX_REAL:-c++}
for arg in "$@"; do
  case $arg in
    *__Slow.cpp | *.slow.gch) exec $compiler "$@" -O0 ;;
    V*___024root__[0-9]*.cpp)
      for word in "$@"; do
        shift
        case $word in
          *__pch.h.fast) set -- "$@" "${word%.fast}" ;;
          *) set -- "$@" "$word" ;;
        esac
      done
      exec $compiler "$@" -O1
      ;;
  esac
done
exec $compiler "$@"
