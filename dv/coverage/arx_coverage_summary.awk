function percent(hit, total) {
  return total ? 100 * hit / total : 0
}

function fail(text) {
  print "coverage: " text > "/dev/stderr"
  failed = 1
  exit 1
}

BEGIN {
  expected_count = split(units, expected, " ")
  printf "" > uncovered
}

/^TN:/ || /^end_of_record$/ || /^(LF|LH|BRF|BRH|FNF|FNH):[0-9]+$/ || /^FNL?:/ || /^FNDA:/ {
  next
}

# files outside the unit folders, the checkers among them, are not the design
/^SF:/ {
  file = substr($0, 4)
  split(file, part, "/")
  unit = (part[1] == "rtl" && part[2] != "sva" && part[3] != "") ? part[2] : ""
  next
}

/^DA:[0-9]+,[0-9]+$/ {
  if (unit == "") next
  split(substr($0, 4), field, ",")
  lines[unit]++
  if (field[2] > 0) {
    lines_hit[unit]++
  } else {
    print file ":" field[1] > uncovered
  }
  next
}

/^BRDA:[0-9]+,[0-9]+,[a-z_]+,([0-9]+|-)$/ {
  if (unit == "") next
  split(substr($0, 6), field, ",")
  branches[unit]++
  if (field[4] != "-" && field[4] > 0) {
    branches_hit[unit]++
  } else {
    print file ":" field[1] " " field[3] > uncovered
  }
  next
}

{
  fail("line " NR " of the lcov file is not understood: " $0)
}

END {
  if (failed) exit 1
  for (index_unit = 1; index_unit <= expected_count; index_unit++) {
    if (!(expected[index_unit] in lines)) fail("no data for unit " expected[index_unit])
  }

  printf "%-10s %21s %21s\n", "unit", "lines", "branches"
  for (index_unit = 1; index_unit <= expected_count; index_unit++) {
    u = expected[index_unit]
    printf "%-10s %7d/%-6d %5.1f%% %7d/%-6d %5.1f%%\n", u, lines_hit[u], lines[u],
      percent(lines_hit[u], lines[u]), branches_hit[u], branches[u],
      percent(branches_hit[u], branches[u])
    all_lines += lines[u]
    all_lines_hit += lines_hit[u]
    all_branches += branches[u]
    all_branches_hit += branches_hit[u]
  }
  for (u in lines) {
    found = 0
    for (index_unit = 1; index_unit <= expected_count; index_unit++) {
      if (expected[index_unit] == u) found = 1
    }
    if (!found) fail("data for " u ", which is not a unit of the design list")
  }

  line_figure = percent(all_lines_hit, all_lines)
  branch_figure = percent(all_branches_hit, all_branches)
  printf "%-10s %7d/%-6d %5.1f%% %7d/%-6d %5.1f%%\n", "rtl", all_lines_hit, all_lines,
    line_figure, all_branches_hit, all_branches, branch_figure
  if (all_lines == 0 || all_branches == 0) fail("no RTL line or branch in the coverage data")
  print "uncovered lines and branches are listed in " uncovered

  if (line_figure < min || branch_figure < min) {
    printf "coverage: RTL lines %.1f%% and branches %.1f%%, required %d%% of each\n",
      line_figure, branch_figure, min
    exit 2
  }
  printf "coverage: RTL lines %.1f%% and branches %.1f%%, at least the required %d%%\n",
    line_figure, branch_figure, min
}
