FNR == NR {
  if (NF && $1 !~ /^#/) line[$1] = $0
  next
}

!NF || $1 ~ /^#/ { next }

NF == 1 {
  if (!($1 in line)) {
    print "select_cases.awk: " $1 " is not a test of " ARGV[1] > "/dev/stderr"
    failed = 1
    exit 1
  }
  print line[$1]
  next
}

{ print }

END { if (failed) exit 1 }
