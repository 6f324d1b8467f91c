# ----------------------------------------------------------------------------
# synth_log.awk : worst setup slack per path group from the log
# ----------------------------------------------------------------------------

# Two figures a group: the estimate of the layout from report_estimate, and
# the ideal timing of report_checks (unbuffered nets, ideal clock). The
# estimate times each module that gatesyn keeps apart (a repeated bank) on
# its own, so the worst path of a group is taken over every module, with
# only the register-to-register paths of a kept module, whose ports are
# inner nets of the design. The
# verdict on the whole design (FLOW-040, with its path in FLOW-046) times
# across those modules and can miss where every module meets, so it is
# given on a line of its own and counts as failing when it misses.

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

/\[FLOW-040\]/ {
  if (match($0, /is missed by [0-9.]+ ps/)) {
    whole = "-" substr($0, RSTART + 13, RLENGTH - 16)
  } else if (match($0, /is met with [0-9.]+ ps/)) {
    whole = substr($0, RSTART + 12, RLENGTH - 15)
  } else {
    whole = "unparsed"
  }
  next
}

/\[FLOW-046\]/ && match($0, /runs from [^ ]+ to [^ ,;]+/) {
  split(substr($0, RSTART + 10, RLENGTH - 10), ends, " to ")
  whole_from = ends[1]
  whole_to = ends[2]
  next
}

section == "estimate" && /^Module / {
  module = $2
  sub(/:$/, "", module)
  prefix = (module == top || top == "") ? "" : module ": "
  if (top == "") {
    top = module
  }
  next
}

section == "estimate" && /^Path from .* slack / {
  name = kind_of($3, $5)
  if (prefix != "" && name != "reg2reg") {
    next
  }
  remember(name)
  if (!(name in estimate) || $NF + 0 < estimate[name] + 0) {
    estimate[name] = $NF
    path_from[name] = prefix $3
    path_to[name] = prefix $5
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

/\[FLOW-042\]/ {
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
  if (whole == "") {
    whole = "missing"
  }
  if (whole == "missing" || whole == "unparsed" || whole + 0 < 0) {
    failing = failing " whole"
  }
  printf "%-10s %10s\n", "whole", whole
  printf "\nslack in ps; estimate: after buffering and clock tree, ideal: before;\n"
  printf "whole: the estimate of the whole design across its modules\n"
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
  if (whole_from != "") {
    printf "%-10s %s\n%-10s %s\n", "whole", whole_from, "", whole_to
  }
}
