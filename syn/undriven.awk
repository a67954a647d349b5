# Lists nets that the front end tied to x because nothing drives them
/^  cell \$buf/ { in_buf = 1; tied = 0; next }
in_buf && /connect \\A [0-9]+'x+$/ { tied = 1 }
in_buf && tied && /connect \\Y / { print "undriven net " $3; found++ }
/^  end/ { in_buf = 0 }
END { exit found > 0 }
