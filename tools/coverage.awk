# Line and branch coverage of the RTL from an lcov file

# Merge the records of one source file, however a test's file list reached it
/^SF:/ {
  file = substr($0, 4)
  rtl = file ~ /(^|\/)rtl\// && file !~ /_(checker|bind)\.sv$/
  sub(/.*(^|\/)rtl\//, "", file)
}

rtl && /^DA:/ {
  split(substr($0, 4), field, ",")
  line_hits[file "," field[1]] += field[2]
}

rtl && /^BRDA:/ {
  split(substr($0, 6), field, ",")
  branch_hits[file "," field[1] "," field[2] "," field[3]] += (field[4] == "-") ? 0 : field[4]
}

END {
  for (key in line_hits) { lines++; lines_hit += line_hits[key] > 0 }
  for (key in branch_hits) { branches++; branches_hit += branch_hits[key] > 0 }
  if (lines == 0) {
    print "error: no RTL lines measured"
    exit 1
  }
  line_share = 100 * lines_hit / lines
  branch_share = branches ? 100 * branches_hit / branches : 100
  printf "RTL lines covered: %d of %d (%.1f%%)\n", lines_hit, lines, line_share
  printf "RTL branches covered: %d of %d (%.1f%%)\n", branches_hit, branches, branch_share
  printf "goal: %d%% of each\n", least
  exit (line_share < least || branch_share < least)
}
