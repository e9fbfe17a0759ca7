# last line, added by the recipe
/^spike-exit / {
  spike_exit = $2
  seen_exit = 1
  next
}

done { next }

# symbols and disassembly of -l
/^core +[0-9]+: >>>>/ { next }
/^core +[0-9]+: 0x/ { next }

# boot ROM
!started {
  if ($3 ~ /^[0-3]$/ && $4 == entry)
    started = 1
  else
    next
}

{ print }

index($0, " mem " tohost " ") {
  done = 1
}

END {
  if (!done) {
    print "commits.awk: no store to tohost in the log" > "/dev/stderr"
    exit 1
  }
  if (!seen_exit || spike_exit != 0) {
    print "commits.awk: spike exited with " spike_exit > "/dev/stderr"
    exit 1
  }
}
