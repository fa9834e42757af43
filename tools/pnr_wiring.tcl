# Wiring check of the release check, in laypnr

# Return the count of opens, dead ends, rings and joints by metal alone
proc wiring_faults {} {
  return [check_wiring]
}
