# Setup slack at WC of the paths between two halves laid out apart
# usage: awk -v reserve=PS -f seq_join.awk HALF_A_SLACKS HALF_B_SLACKS
# Each input file is written by port_slack.tcl. A path that crosses once gets
# the output's and the input's slack less the reserve. A path that leaves a
# half, runs through the other and comes back crosses twice, so it gets the
# reserve taken twice, with the worst output of the half it starts in.

FNR == 1 {
  half++
}

$3 == "none" {
  next
}

$2 == "output" {
  outputs[half, $1] = $3
  if (!((half) in worst_output) || $3 < worst_output[half]) {
    worst_output[half] = $3
  }
  if ($5 != "none") {
    through[half, $1] = $5
    halves_with_through[half] = 1
  }
}

$2 == "input" {
  inputs[half, $1] = $3
  names[$1] = 1
}

function note(slack, what) {
  count++
  if (count == 1 || slack < worst) {
    worst = slack
    worst_what = what
  }
}

END {
  if (length(halves_with_through) > 1) {
    print "both halves pass an input on to an output, which the join does not cover"
    exit 1
  }
  for (name in names) {
    for (a = 1; a <= 2; a++) {
      b = 3 - a
      if (!((a, name) in outputs) || !((b, name) in inputs)) {
        continue
      }
      note(outputs[a, name] + inputs[b, name] - reserve, name)
      if ((a, name) in through) {
        note(worst_output[b] + through[a, name] + inputs[b, name] - 2 * reserve, name " and back")
      }
    }
  }
  if (count == 0) {
    print "no timed path between the halves"
    exit 1
  }
  printf "%-10s joined setup WC %.1f ps at %s, %d crossings timed\n", "snk_seq", worst, worst_what, count
  exit worst < 0
}
