# ----------------------------------------------------------------------------
# synth_log.awk : worst setup slack per path group from the log
# ----------------------------------------------------------------------------

# Two figures a group: the estimate of the layout from report_estimate, and
# the ideal timing of report_checks (unbuffered nets, ideal clock). Both are
# printed worst first, so the first path of a group is its worst, and its
# start and end close the summary.

function kind_of(start, end) {
  return (start ~ /\// ? "reg" : "in") "2" (end ~ /\// ? "reg" : "out")
}

function remember(name) {
  if (!(name in known)) {
    known[name] = 1
    order[++groups] = name
  }
}

/^=== / {
  section = $2
  next
}

section == "estimate" && /^Path from .* slack / {
  name = kind_of($3, $5)
  sub(/:$/, "", name)
  remember(name)
  if (!(name in estimate)) {
    estimate[name] = $NF
    path_from[name] = $3
    path_to[name] = $5
    sub(/:$/, "", path_to[name])
  }
  next
}

/^--- group / {
  group = $3
  remember(group)
  next
}

section == "paths" && group != "" && !(group in ideal) && /^Endpoint .*, slack / {
  ideal[group] = $NF
}

/FLOW-042/ {
  out_of_reach = 1
}

END {
  printf "\n%-10s %10s %10s\n", "group", "estimate", "ideal"
  for (i = 1; i <= groups; i++) {
    name = order[i]
    printf "%-10s %10s %10s\n", name,
      (name in estimate ? estimate[name] : "-"), (name in ideal ? ideal[name] : "-")
    if ((name in estimate) && estimate[name] + 0 < 0) {
      failing = failing " " name
    }
  }
  printf "\nslack in ps; estimate: after buffering and clock tree, ideal: before\n"
  printf "%-12s %s\n", "failing", (failing == "" ? "none" : substr(failing, 2))
  if (out_of_reach) {
    printf "%-12s %s\n", "note", "clock out of reach, the whole clock was relaxed"
  }
  printf "\nworst path of each group by the estimate\n"
  for (i = 1; i <= groups; i++) {
    name = order[i]
    if (name in path_from) {
      printf "%-10s %s\n%-10s %s\n", name, path_from[name], "", path_to[name]
    }
  }
}
