# Setup margin and estimated setup slack under it (ps), CPU time (s) and peak
# memory (MB) from a gatesyn log whose first line the Makefile wrote

/^setup margin [0-9]+ ps$/ {
  margin = $3
}

/\[FLOW-040\]/ {
  if (match($0, /is met with -?[0-9.]+ ps/)) {
    split(substr($0, RSTART, RLENGTH), words, " ")
    slack = words[4]
  } else if (match($0, /is missed by [0-9.]+ ps/)) {
    split(substr($0, RSTART, RLENGTH), words, " ")
    slack = -words[4]
  } else if (match($0, /period comes to [0-9.]+ ps under a clock of [0-9.]+ ps/)) {
    # A speed build finds its own period; the slack is taken at the SDC's clock
    split(substr($0, RSTART, RLENGTH), words, " ")
    slack = words[10] - words[4]
  }
}

/^cpu [0-9.]+ s$/ {
  cpu = $2
}

/^peak memory [0-9]+ MB$/ {
  memory = $3
}

END {
  if (margin == "" || slack == "" || cpu == "" || memory == "") {
    print FILENAME ": no setup margin, FLOW-040 slack, cpu or peak memory line" > "/dev/stderr"
    exit 1
  }
  print margin, slack, cpu, memory
}
