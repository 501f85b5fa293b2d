#!/bin/sh
log=$1
top=$2

# TOP MODULE
# A file list names the top, or includes the list that does
list_tops() {
  sed -n 's/^--top-module[[:space:]]*//p' "$1"
  for list in $(sed -n 's/^-f[[:space:]]*//p' "$1"); do
    list_tops "$list"
  done
}
case $top in
  *.f) top=$(list_tops "$top" | sort -u) ;;
esac
case $top in
  "" | *[[:space:]]*)
    echo "ERROR: no single top module in $2" >&2
    exit 1
    ;;
esac

# VERDICT
# The last line the testbench prints must be its own summary, PASS and its
# top module's name, alone or followed by ": " or " (", and no line may
# report a failure. The lines Verilator adds after $finish start with "- ".
# The caller checks the exit status.
test -f "$log" || { echo "ERROR: no log $log" >&2; exit 1; }
awk -v pass="PASS $top" '
  /^(\[[^]]*\] )?(FAIL|ERROR|%Error|%Fatal)/ { failed = 1 }
  NF && !/^- / { last = $0 }
  END {
    exit failed || !(last == pass || index(last, pass ": ") == 1 || index(last, pass " (") == 1)
  }' "$log"
