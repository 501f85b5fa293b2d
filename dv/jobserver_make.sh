#!/bin/sh
# Verilator runs its generated makefile with its own -j, which would add its
# jobs to those make already runs. Under make's jobserver the -j is dropped,
# so the C++ compiles draw from the shared job limit instead.
case " $MAKEFLAGS " in
  *" --jobserver-auth="* | *" --jobserver-fds="*) ;;
  *) exec make "$@" ;;
esac

skip=0
for arg do
  shift
  if [ "$skip" = 1 ]; then
    skip=0
    continue
  fi
  case "$arg" in
    -j | --jobs) skip=1 ;;
    -j* | --jobs=*) ;;
    *) set -- "$@" "$arg" ;;
  esac
done
exec make "$@"
