# Lists nets that the front end tied to x because nothing drives them
/attribute \\src/ { src = $3 }
/^  cell \$buf/ { in_buf = 1; buf_src = src; next }
in_buf && /connect \\A [0-9]+'x+$/ { print "undriven net at " buf_src; found++ }
/^  end/ { in_buf = 0 }
END { exit found > 0 }
