FNR == 1 {
  runs[++count] = FILENAME
  name = FILENAME
  sub(/.*\//, "", name)
  sub(/\.log$/, "", name)
  split(name, part, "_")
  channel[FILENAME] = part[1]
  gain[FILENAME] = part[2] == "gain" ? "1.25" : "nominal"
}

/^  grade [0-3]: / {
  grade = substr($2, 1, 1)
  symbols[FILENAME, grade] = $3
  errors[FILENAME, grade] = $5
  ser[FILENAME, grade] = $8
  sub(/,$/, "", ser[FILENAME, grade])
  few[FILENAME, grade] = /too few errors/
  graded[FILENAME]++
}

/^grade order: / { order[FILENAME] = substr($0, 14) }
/^FAIL: / { fails[FILENAME] = fails[FILENAME] "\n    " substr($0, 7) }
/^RESULT / { result[FILENAME] = $2 }
/^exit status / { status[FILENAME] = $3 }

END {
  printf "%-8s  %-7s  %5s  %10s  %7s  %11s\n",
         "channel", "gain", "grade", "symbols", "errors", "SER"
  bad = 0
  for (index_run = 1; index_run <= count; ++index_run) {
    run = runs[index_run]
    for (grade = 0; grade < 4; ++grade) {
      if (!((run, grade) in symbols)) continue
      printf "%-8s  %-7s  %5d  %10s  %7s  %11s%s\n", channel[run], gain[run], grade,
             symbols[run, grade], errors[run, grade], ser[run, grade],
             few[run, grade] ? "  too few errors to compare" : ""
    }
  }
  for (index_run = 1; index_run <= count; ++index_run) {
    run = runs[index_run]
    verdict = "order " (run in order ? order[run] : "missing")
    if (graded[run] != 4 || !(run in order) || result[run] != "PASS" || status[run] != "0") {
      bad = 1
      verdict = verdict ", run " (run in result ? result[run] : "without a result") \
                ", exit status " (run in status ? status[run] : "missing")
    }
    printf "%s, gain %s: %s%s\n", channel[run], gain[run], verdict, fails[run]
  }
  if (count == 0) {
    print "grades: no log was read"
    bad = 1
  }
  print bad ? "grades: FAIL" : "grades: PASS"
  exit bad
}
