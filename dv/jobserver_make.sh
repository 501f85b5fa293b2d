#!/bin/sh
# Verilator runs its generated makefile with its own -j, which would add its
# jobs to those make already runs. Under make's jobserver the -j is dropped,
# so the C++ compiles draw from the shared job limit instead.
jobserver=0
case " $MAKEFLAGS " in
  *" --jobserver-auth="* | *" --jobserver-fds="*) jobserver=1 ;;
esac

# ARGUMENTS
skip=0
next_is_dir=0
dir=.
for arg do
  shift
  if [ "$skip" = 1 ]; then
    skip=0
    continue
  fi
  if [ "$next_is_dir" = 1 ]; then
    next_is_dir=0
    dir="$arg"
  fi
  case "$arg" in
    -C) next_is_dir=1 ;;
    -C*) dir="${arg#-C}" ;;
  esac
  if [ "$jobserver" = 1 ]; then
    case "$arg" in
      -j | --jobs)
        skip=1
        continue
        ;;
      -j* | --jobs=*) continue ;;
    esac
  fi
  set -- "$@" "$arg"
done

# BUILD AND PRUNE
# The two precompiled headers take about 170 MB in every model folder, nine
# tenths of it, and are needed only while the model compiles. They are removed
# once the model is linked, so that a full run fits a small CI disk. A later
# build in the same folder makes them again, from the compiler cache.
make "$@" || exit $?
rm -f "$dir"/*.gch
