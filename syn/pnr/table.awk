# ----------------------------------------------------------------------------
# table.awk : pass table of finished layouts
# ----------------------------------------------------------------------------
# Reads the result.txt or failed.txt files that make pnr leaves, one per
# block, and prints one Markdown row each in the order given. The exit status
# is 0 when every row passes, 1 when a complete row fails and 3 when a field
# is missing or unreadable.

function signed(value) {
  return (value >= 0 ? "+" : "") sprintf("%.1f", value)
}

function grouped(value,    text) {
  text = sprintf("%d", value)
  while (text ~ /[0-9][0-9][0-9][0-9]/) sub(/[0-9][0-9][0-9]($|,)/, ",&", text)
  return text
}

# Value of one field, or "missing" when it is absent or malformed
function shown(file, name,    value) {
  if (!((file, name) in field) || field[file, name] !~ form[name]) return "missing"
  value = field[file, name]
  if (name ~ /\.(max|min)$/) return signed(value)
  if (name == "cells") return grouped(value)
  if (name == "unit") return "`" value "`"
  return value
}

function row(file,    name, text, complete, passes, i) {
  complete = !(file in unreadable)
  text = "|"
  for (i = 1; i <= count; i++) {
    name = columns[i]
    text = text " " shown(file, name) " |"
    if (shown(file, name) == "missing") complete = 0
  }
  passes = complete && field[file, "routed"] == "yes" && field[file, "drc"] == 0 &&
           field[file, "WC.max"] >= 0 && field[file, "WC.min"] >= 0 &&
           field[file, "BC.max"] >= 0 && field[file, "BC.min"] >= 0
  print text " " (passes ? "yes" : "no") " |"
  if (!complete) return 3
  return passes ? 0 : 1
}

BEGIN {
  count = split("unit ports cells macros routed drc WC.max WC.min BC.max BC.min minutes", columns)
  for (i = 1; i <= count; i++) form[columns[i]] = "^[0-9]+$"
  form["ports"]  = "^[1-9][0-9]*$"
  form["unit"]   = "^[A-Za-z_][A-Za-z0-9_]*$"
  form["routed"] = "^(yes|no)$"
  form["WC.max"] = form["WC.min"] = form["BC.max"] = form["BC.min"] = "^-?[0-9]+\\.[0-9]$"

  print "| Block | Ports | Cells | Macros | Every net routed | DRC violations | WC setup | WC hold | BC setup | BC hold | Run time (min) | Passes |"
  print "|---|---|---|---|---|---|---|---|---|---|---|---|"
}

# A line that is not one known field with one value, or a field given twice,
# makes the whole file unreadable
NF != 2 || !($1 in form) || ((FILENAME, $1) in field) { unreadable[FILENAME] }
{ field[FILENAME, $1] = $2 }

# Empty files get a row too, so rows follow the argument list
END {
  status = 0
  for (i = 1; i < ARGC; i++) {
    if (ARGV[i] ~ /=/) continue
    code = row(ARGV[i])
    if (code > status) status = code
  }
  exit status
}
