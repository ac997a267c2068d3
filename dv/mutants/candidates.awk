# run.sh replaces the first occurrence of the old text, so a fault is kept
# only where that occurrence is the one meant.
function emit(op, pos, old, new) {
  if (pos > 0 && index($0, old) == pos)
    printf "%s\t%d\t%s\t%s\t%s\t%s\n", FILENAME, FNR, class, op, old, new
}

function swap(op, from, to,   p) {
  p = index(code, from)
  if (p > 0) emit(op, p, from, to)
}

function invert_if(   p, i, depth, c) {
  if (!match(code, /(^|[^A-Za-z0-9_])if \(/)) return
  p = RSTART + RLENGTH - 1
  depth = 0
  for (i = p; i <= length(code); i++) {
    c = substr(code, i, 1)
    if (c == "(") depth++
    if (c == ")" && --depth == 0) break
  }
  if (depth != 0) return
  emit("invert-cond", p - 3, substr(code, p - 3, i - p + 4), \
       "if (!" substr(code, p, i - p + 1) ")")
}

function bump_const(   old, val, width, p) {
  if (match(code, /[0-9]+'[dD][0-9]+/) && substr(code, RSTART - 1, 1) !~ /[A-Za-z0-9_]/) {
    old = substr(code, RSTART, RLENGTH)
    p = index(old, "'")
    width = substr(old, 1, p + 1)
    val = substr(old, p + 2) + 0
    emit("const-1", RSTART, old, width (val > 0 ? val - 1 : val + 1))
  } else if (match(code, /1'b[01]/) && substr(code, RSTART - 1, 1) !~ /[A-Za-z0-9_]/) {
    old = substr(code, RSTART, RLENGTH)
    emit("const-1", RSTART, old, old == "1'b0" ? "1'b1" : "1'b0")
  }
}

function drop_not(   p) {
  if (match(code, /[~!][A-Za-z_(]/))
    emit("drop-not", RSTART, substr(code, RSTART, 2), substr(code, RSTART + 1, 1))
}

function tie_bit(   rhs, off) {
  off = index(code, "=")
  if (off == 0) return
  rhs = substr(code, off + 1)
  if (match(rhs, /[A-Za-z_][A-Za-z0-9_]*\[[0-9]+\]/) && substr(rhs, RSTART - 1, 1) !~ /[A-Za-z0-9_'.]/)
    emit("tie-bit", off + RSTART, substr(rhs, RSTART, RLENGTH), "1'b0")
}

FNR == 1 { in_block = 0 }

{
  code = $0
  sub(/\/\/.*/, "", code)
  if (code ~ /\/\*/) in_block = 1
  if (in_block) { if (code ~ /\*\//) in_block = 0; next }
  if (code ~ /\t/ || code ~ /^[ \t]*(`|module|input|output|inout|localparam|parameter|integer|genvar|for|function|task)/) next
  if (code !~ /=/ && code !~ /(^|[^A-Za-z0-9_])(if|case|casez) \(/) next
  if (code ~ /if \(!?[A-Za-z_]*rst/) next
  rhs = substr(code, index(code, "=") + 1)
  if (rhs ~ /^[ \t]*(\{[^;]*\{1'b[01]\}\}|[0-9]+'[bBdDhH][0-9a-fA-F_]+)[ \t]*;[ \t]*$/) next

  lhs = ""
  if (match(code, /[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*[ \t]*<?=[^=]/)) {
    lhs = substr(code, RSTART, RLENGTH)
    sub(/[^A-Za-z0-9_].*/, "", lhs)
  }
  counter = lhs != "" && index(code, lhs " + ") + index(code, lhs " - ") > 0
  if (code ~ /(^|[^A-Za-z0-9_])(if|case|casez) \(/ || lhs ~ CONTROL || counter) class = "control"
  else class = "datapath"

  # A replication count that only widens a truncated concatenation gives an
  # equivalent row, so widths inside {(...) {...}} are not swapped.
  if (code !~ /\{\([^)]*\) *\{/) {
    swap("add-sub", " + ", " - ")
    swap("sub-add", " - ", " + ")
  }
  swap("eq-ne", " == ", " != ")
  swap("ne-eq", " != ", " == ")
  swap("and-or", " & ", " | ")
  swap("land-lor", " && ", " || ")
  swap("ge-gt", " >= ", " > ")
  swap("gt-ge", " > ", " >= ")
  swap("lt-le", " < ", " <= ")
  invert_if()
  bump_const()
  drop_not()
  tie_bit()
}
