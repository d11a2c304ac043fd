#!/bin/sh
# gcc spends over twenty minutes at -Os on a generated file of several megabytes, which
# holds the testbench's one huge evaluation function, and half a minute at -O0, so such a
# file is compiled without optimization. It reads the plain header then, since the
# precompiled one was built with the other options.
compiler=${COV_CXX_REAL:-c++}
for arg in "$@"; do
  case $arg in
    *.cpp)
      if [ -f "$arg" ] && [ "$(wc -c <"$arg")" -gt 2000000 ]; then
        for word in "$@"; do
          shift
          case $word in
            *__pch.h.fast) set -- "$@" "${word%.fast}" ;;
            *) set -- "$@" "$word" ;;
          esac
        done
        exec $compiler "$@" -O0
      fi
      ;;
  esac
done
exec $compiler "$@"
