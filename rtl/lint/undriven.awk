# Yosys-slang ties every undriven bit to a constant x through a $buf cell.
# Report those cells from the RTLIL dump written after proc.
/^ *module / { module = $2 }
/^ *cell \$buf / { in_buf = 1; tied = 0; next }
in_buf && /^ *connect \\A .*[0-9]+'x+/ { tied = 1 }
in_buf && /^ *connect \\Y / {
  if (tied) {
    sub(/^ *connect \\Y /, "")
    print "undriven: " module " " $0
    found = 1
  }
}
in_buf && /^ *end/ { in_buf = 0 }
END { exit found }
