function fail(text) {
  failures++
  print "FAIL " text
}

function glob_regex(glob,    regex) {
  regex = glob
  gsub(/[.+?()|^$]/, "\\\\&", regex)
  gsub(/\*/, "[^ ]*", regex)
  return "^" regex "$"
}

function percent(hit, total) {
  return total == 0 ? "-" : sprintf("%.1f%%", 100 * hit / total)
}

# exclusion that takes a point of file at line, 0 for none
function excluded(file, line,    e) {
  for (e = 1; e <= exclusion_count; e++) {
    if (file ~ exclusion_regex[e] && (exclusion_first[e] == 0 \
        || (line >= exclusion_first[e] && line <= exclusion_last[e]))) return e
  }
  return 0
}

function unit_of(file,    parts) {
  split(file, parts, "/")
  return parts[2]
}

function add_line(file, line, count,    key) {
  key = file SUBSEP line
  if (!(key in line_total)) {
    line_total[key] = 1
    line_exclusion[key] = excluded(file, line)
  }
  if (count > 0) line_hit[key] = 1
}

# sources
ARGIND == 1 {
  source_built[$1] = $2
  units[unit_of($1)] = 1
  next
}

# exclusions: file glob, lines (all, N or N-M) and reason
ARGIND == 2 {
  if ($0 ~ /^[ \t]*(#|$)/) next
  if (NF < 3 || $2 !~ /^(all|[0-9]+|[0-9]+-[0-9]+)$/) {
    fail("exclusion without file, lines and reason: " $0)
    next
  }
  exclusion_count++
  exclusion_text[exclusion_count] = $0
  exclusion_glob[exclusion_count] = $1
  exclusion_regex[exclusion_count] = glob_regex($1)
  if ($2 == "all") {
    exclusion_first[exclusion_count] = 0
  } else {
    split($2, range, "-")
    exclusion_first[exclusion_count] = range[1]
    exclusion_last[exclusion_count] = (2 in range) ? range[2] : range[1]
  }
  reason = $0
  sub(/^[^ \t]+[ \t]+[^ \t]+[ \t]+/, "", reason)
  exclusion_reason[exclusion_count] = reason
  delete range
  next
}

# cover points in the testbench sources
ARGIND == 3 {
  if ($1 == "point") {
    cover_expected[$2] = $3
  } else {
    fail("cover property without a label at " $2)
  }
  next
}

# coverage data
FNR == 1 && $0 ~ /^# SystemC::Coverage-3/ {
  header_seen = 1
  next
}

{
  if ($0 !~ /^C '.*' [0-9]+$/) {
    fail("unparsed line " FNR " of " FILENAME ": " substr($0, 1, 120))
    next
  }
  count = $NF + 0
  body = $0
  sub(/^C '/, "", body)
  sub(/' [0-9]+$/, "", body)
  delete point
  pairs = split(body, fields, "\001")
  for (p = 2; p <= pairs; p++) {
    at = index(fields[p], "\002")
    point[substr(fields[p], 1, at - 1)] = substr(fields[p], at + 1)
  }

  # cover properties and covergroup bins, under module and label or covergroup and bin; Verilator
  # appends a suffix such as __P4 to the name of a module built with parameters
  if (point["t"] == "user") {
    name = point["page"]
    sub(/^v_user\//, "", name)
    sub(/__.*$/, "", name)
    name = name "." point["o"]
    cover_count[name] += count
    next
  }
  if (point["t"] == "covergroup") {
    name = point["page"]
    sub(/^v_covergroup\//, "", name)
    name = name "." point["bin"]
    cover_count[name] += count
    next
  }
  if (point["t"] != "line" && point["t"] != "branch") {
    fail("unknown coverage point type " point["t"] " in line " FNR)
    next
  }

  file = point["f"]
  if (file !~ /^rtl\//) {
    outside++
    next
  }
  if (!(file in source_built)) {
    fail("coverage data of " file ", which is not an RTL source")
    next
  }
  file_seen[file] = 1

  # a point other than a block is one arm of an if, case or conditional
  if (point["o"] != "block") {
    key = file SUBSEP point["l"] SUBSEP point["n"] SUBSEP point["o"]
    if (!(key in branch_total)) {
      branch_total[key] = 1
      branch_exclusion[key] = excluded(file, point["l"] + 0)
    }
    if (count > 0) branch_hit[key] = 1
  }

  # lines of the point, or its first line for an arm without statements, as in the lcov output of
  # verilator_coverage
  spans = ("S" in point) ? point["S"] : point["l"]
  ranges = split(spans, span, ",")
  for (r = 1; r <= ranges; r++) {
    bounds = split(span[r], bound, "-")
    last = bounds == 2 ? bound[2] + 0 : bound[1] + 0
    for (line = bound[1] + 0; line <= last; line++) add_line(file, line, count)
  }
}

END {
  if (!header_seen) fail("coverage data without its header")

  # totals per unit, excluded points apart
  for (key in line_total) {
    split(key, part, SUBSEP)
    unit = unit_of(part[1])
    if (line_exclusion[key]) {
      exclusion_lines[line_exclusion[key]]++
      unit_excluded_lines[unit]++
      continue
    }
    unit_lines[unit]++
    all_lines++
    if (key in line_hit) {
      unit_lines_hit[unit]++
      all_lines_hit++
    }
  }
  for (key in branch_total) {
    split(key, part, SUBSEP)
    unit = unit_of(part[1])
    if (branch_exclusion[key]) {
      exclusion_branches[branch_exclusion[key]]++
      unit_excluded_branches[unit]++
      continue
    }
    unit_branches[unit]++
    all_branches++
    if (key in branch_hit) {
      unit_branches_hit[unit]++
      all_branches_hit++
    }
  }

  print "RTL lines and branches hit"
  print ""
  format = "%-8s %19s %19s %10s %9s  %s\n"
  printf format, "unit", "lines", "branches", "excl lines", "branches", ""
  PROCINFO["sorted_in"] = "@ind_str_asc"
  for (unit in units) {
    under = unit_lines_hit[unit] * 100 < target * unit_lines[unit] \
      || unit_branches_hit[unit] * 100 < target * unit_branches[unit]
    printf format, unit, \
      sprintf("%d/%d %s", unit_lines_hit[unit], unit_lines[unit], percent(unit_lines_hit[unit], unit_lines[unit])), \
      sprintf("%d/%d %s", unit_branches_hit[unit], unit_branches[unit], percent(unit_branches_hit[unit], unit_branches[unit])), \
      unit_excluded_lines[unit] + 0, unit_excluded_branches[unit] + 0, under ? "under " target "%" : ""
  }
  printf format, "total", \
    sprintf("%d/%d %s", all_lines_hit, all_lines, percent(all_lines_hit, all_lines)), \
    sprintf("%d/%d %s", all_branches_hit, all_branches, percent(all_branches_hit, all_branches)), "", "", ""
  print ""

  # sources without points, which are either not built or hold no procedural code
  for (file in source_built) {
    if (file in file_seen) continue
    whole = excluded(file, 0)
    if (whole && exclusion_first[whole] == 0) {
      exclusion_files[whole]++
      continue
    }
    if (source_built[file] == 1) {
      quiet = quiet " " file
    } else {
      fail("no coverage data of " file ", which no testbench of the run builds")
    }
  }
  if (quiet != "") print "Built sources without coverage points (no procedural code elaborated):" quiet "\n"

  print "Exclusions"
  print ""
  for (e = 1; e <= exclusion_count; e++) {
    printf "%s %s: %d lines, %d branches, %d files without data (%s)\n", exclusion_glob[e], \
      exclusion_first[e] == 0 ? "all" : exclusion_first[e] "-" exclusion_last[e], \
      exclusion_lines[e], exclusion_branches[e], exclusion_files[e], exclusion_reason[e]
    if (exclusion_lines[e] + exclusion_branches[e] + exclusion_files[e] == 0) {
      fail("exclusion that takes nothing: " exclusion_text[e])
    }
  }
  if (outside > 0) print "Points outside rtl/, not counted: " outside
  print ""

  print "Cover points"
  print ""
  for (name in cover_expected) {
    if (!(name in cover_count)) {
      fail("cover point " name " (" cover_expected[name] ") has no data")
      covers_missed = covers_missed " " name
      covers_total++
    }
  }
  for (name in cover_count) {
    covers_total++
    if (!(name in cover_expected)) fail("cover point " name " found in no source of dv")
    if (cover_count[name] > 0) {
      printf "hit    %s %d\n", name, cover_count[name]
      covers_hit++
    } else {
      printf "missed %s\n", name
      covers_missed = covers_missed " " name
    }
  }
  print ""

  # verdicts
  if (all_lines == 0 || all_branches == 0) fail("coverage report (no RTL lines or branches)")
  verdict = all_lines_hit * 100 >= target * all_lines ? "PASS" : "FAIL"
  if (verdict == "FAIL") failures++
  printf "%s coverage RTL lines %s against %d%%\n", verdict, percent(all_lines_hit, all_lines), target
  verdict = all_branches_hit * 100 >= target * all_branches ? "PASS" : "FAIL"
  if (verdict == "FAIL") failures++
  printf "%s coverage RTL branches %s against %d%%\n", verdict, percent(all_branches_hit, all_branches), target
  if (covers_missed != "") {
    fail(sprintf("coverage cover points %d of %d hit, missed:%s", covers_hit, covers_total, covers_missed))
  } else if (covers_total == 0) {
    fail("coverage cover points (none found)")
  } else {
    printf "PASS coverage cover points %d of %d hit\n", covers_hit, covers_total
  }
  exit failures > 0
}
