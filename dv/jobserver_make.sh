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

# STAND-INS FOR UNUSED PRECOMPILED HEADERS
# A build given VK_PCH_I_FAST= compiles without the precompiled headers, so
# that the compiler cache can hit, but every object still depends on them.
# Empty stand-ins newer than the header keep make from compiling two headers
# that nothing reads.
for arg do
  if [ "$arg" = "VK_PCH_I_FAST=" ]; then
    for header in "$dir"/*__pch.h; do
      [ -f "$header" ] && touch "$header.fast.gch" "$header.slow.gch"
    done
  fi
done

# BUILD AND PRUNE
# The two precompiled headers take about 170 MB in every model folder, and the
# objects most of the rest. Neither is read once the model is linked, and a
# later build in the same folder recompiles every object anyway, because each
# depends on a header that is gone. Both are removed, built or not, so that a
# full run fits a small CI disk. The generated sources, the logs and the
# executable stay.
status=0
make "$@" || status=$?
rm -f "$dir"/*.gch "$dir"/*.o "$dir"/*.a
exit "$status"
