#!/bin/sh
# Verilator passes its own -j to the make it runs. Under make's jobserver it
# is dropped here, so the C++ compiles share the job limit.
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

# UNUSED PRECOMPILED HEADERS
# A build without them (VK_PCH_I_FAST=) still depends on them, so empty
# stand-ins newer than the header keep make from compiling them.
for arg do
  if [ "$arg" = "VK_PCH_I_FAST=" ]; then
    for header in "$dir"/*__pch.h; do
      [ -f "$header" ] && touch "$header.fast.gch" "$header.slow.gch"
    done
  fi
done

# BUILD AND PRUNE
# Headers and objects take most of a model folder and are not read once the
# model is linked, so they go, built or not, to fit a small CI disk.
status=0
make "$@" || status=$?
rm -f "$dir"/*.gch "$dir"/*.o "$dir"/*.a
exit "$status"
