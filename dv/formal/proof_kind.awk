FNR == 1 {
  file++
}

file == 1 && /^\[/ {
  section = $1
  next
}

file == 1 && section == "[options]" && $1 == "mode" {
  mode = $2
}

file == 1 && section == "[options]" && $1 == "depth" {
  depth = $2
}

file == 1 && section == "[engines]" && NF && engine == "" {
  engine = $0
}

file == 2 && /summary: successful proof by k-induction/ {
  induction = 1
}

file == 2 && tolower($0) ~ /summary: engine_[0-9]+ \(.*\) returned pass$/ {
  passed = 1
}

END {
  pdr = (engine ~ /^abc +pdr/)
  if (mode == "prove" && pdr) {
    kind = "unbounded (abc pdr)"
    confirmed = passed
  } else if (mode == "prove") {
    kind = "unbounded (k-induction, depth " depth ")"
    confirmed = induction && depth != ""
  } else if (mode == "bmc") {
    kind = "bounded, depth " depth
    confirmed = passed && depth != ""
  } else {
    kind = "mode " mode
    confirmed = 0
  }
  print kind
  exit !confirmed
}
