# Summary of a netlist run

# Each line starts with its wall time in seconds
{
  time = $1
  line = $0
  sub(/^[^ ]* /, "", line)
}

/ top: [0-9]+ frames/ && loaded == "" {
  loaded = time
}

/ netlist: control outputs known / {
  known++
}

/ top: [a-z0-9_]+ (PASS|FAIL)/ {
  results = results "\n  " line
}

/ top: [0-9]+ passed, [0-9]+ failed/ {
  passed = $3
  failed = $5
}

/ netlist: [0-9]+ cycles, control outputs checked on / {
  cycles = $3
  checked = $9
  sub(/,/, "", checked)
  unknown = $12
}

END {
  verdict = "PASS"

  # Check every part of the run
  if (status != 0) {
    problems = problems "\n  the simulator exited with status " status
  }
  if (passed == "" || passed != tests || failed != 0) {
    problems = problems "\n  expected " tests " tests passed and none failed, got " \
      (passed == "" ? "no result line" : passed " passed and " failed " failed")
  }
  if (known == 0) {
    problems = problems "\n  no release of reset with every control output known"
  }
  if (cycles == "") {
    problems = problems "\n  no cycle count from the netlist shell"
  } else if (unknown != 0) {
    problems = problems "\n  control outputs unknown on " unknown " cycles"
  }
  if (problems != "") {
    verdict = "FAIL"
  }

  # Report the figures
  if (loaded != "" && cycles != "") {
    run = time - loaded
    printf "netlist: compile and load %.0f s, simulation %.0f s, %d cycles, %.1f cycles per second\n",
      loaded - start, run, cycles, (run > 0 ? cycles / run : 0)
  }
  if (results != "") {
    print "netlist: test results" results
  }
  if (cycles != "") {
    printf "netlist: control outputs known after %d releases of reset, checked on %d cycles\n",
      known, checked
  }
  print "netlist: " verdict problems
  exit (verdict == "PASS" ? 0 : 1)
}
