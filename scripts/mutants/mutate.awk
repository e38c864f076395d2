# =============================================================================
# mutate.awk : list and apply one-line mutation operators
# =============================================================================
#
# mode=list   prints file, line, class, variant and text of every candidate
# mode=apply  prints old and new text of line `target` under `variant`

function trim(s) {
  sub(/^[ \t]+/, "", s)
  sub(/[ \t]+$/, "", s)
  return s
}

# -----------------------------------------------------------------------------
# Literals
# -----------------------------------------------------------------------------
function digits_value(text, base,    i, c, v, k) {
  gsub(/_/, "", text)
  v = 0
  for (i = 1; i <= length(text); i++) {
    c = tolower(substr(text, i, 1))
    k = index("0123456789abcdef", c) - 1
    if (k < 0 || k >= base) return -1
    v = v * base + k
  }
  return v
}

function format_value(v, base, width,    s, d) {
  s = ""
  if (base == 10) return sprintf("%d", v)
  while (v > 0) {
    d = v % base
    s = substr("0123456789abcdef", d + 1, 1) s
    v = int(v / base)
  }
  if (s == "") s = "0"
  while (length(s) < width) s = "0" s
  return s
}

function base_of(letter) {
  letter = tolower(letter)
  if (letter == "b") return 2
  if (letter == "d") return 10
  if (letter == "h") return 16
  return 0
}

# New text for a sized literal raised (+1), lowered (-1) or inverted (0), or
# "" where the result does not fit.
function literal_change(lit, how,    parts, width, base, text, v, nv, top) {
  if (!match(lit, /^[0-9]+'[bBdDhH]/)) return ""
  width = substr(lit, 1, index(lit, "'") - 1) + 0
  base = base_of(substr(lit, index(lit, "'") + 1, 1))
  text = substr(lit, index(lit, "'") + 2)
  if (base == 0 || width > 48) return ""
  v = digits_value(text, base)
  if (v < 0) return ""
  top = 2 ^ width - 1
  if (how == 1) nv = v + 1
  else if (how == -1) nv = v - 1
  else nv = top - v
  if (nv < 0 || nv > top) return ""
  gsub(/_/, "", text)
  return substr(lit, 1, index(lit, "'") + 1) format_value(nv, base, length(text))
}

# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
# Each returns the mutated code, or "" where the operator does not apply.
function op_eq(code,    p) {
  p = match(code, /[^=!]==[^=]/)
  if (p) return substr(code, 1, p) "!=" substr(code, p + 3)
  p = match(code, /!=[^=]/)
  if (p) return substr(code, 1, p - 1) "==" substr(code, p + 2)
  return ""
}

function op_logic(code,    p) {
  p = index(code, "&&")
  if (p) return substr(code, 1, p - 1) "||" substr(code, p + 2)
  p = index(code, "||")
  if (p) return substr(code, 1, p - 1) "&&" substr(code, p + 2)
  p = match(code, /[^&~]&[^&=]/)
  if (p) return substr(code, 1, p) "|" substr(code, p + 2)
  p = match(code, /[^|~]\|[^|=]/)
  if (p) return substr(code, 1, p) "&" substr(code, p + 2)
  return ""
}

function op_not(code,    p) {
  p = index(code, "~")
  if (p) return substr(code, 1, p - 1) substr(code, p + 1)
  p = match(code, /![^=]/)
  if (p) return substr(code, 1, p - 1) substr(code, p + 1)
  return ""
}

# Constants outside brackets and replication counts
function op_const(code, how,    rest, done, start, size, lit, nl, m) {
  done = ""
  rest = code
  while (match(rest, /[0-9]+'[bBdDhH][0-9a-fA-F_]+|[A-Za-z_$][A-Za-z0-9_$]*|\[[^]]*\]|[0-9]+\{|[0-9]+/)) {
    start = RSTART
    size = RLENGTH
    lit = substr(rest, start, size)
    if (lit ~ /'/) {
      nl = literal_change(lit, how)
      if (nl != "") return done substr(rest, 1, start - 1) nl substr(rest, start + size)
    } else if (lit ~ /^[0-9]+$/) {
      m = lit + how
      if (m >= 0) return done substr(rest, 1, start - 1) m substr(rest, start + size)
    }
    done = done substr(rest, 1, start + size - 1)
    rest = substr(rest, start + size)
  }
  return ""
}

function op_index(code, how,    p, k) {
  if (!match(code, /[A-Za-z0-9_)\]]\[[0-9]+\]/)) return ""
  p = RSTART + 2
  k = substr(code, p, RLENGTH - 3) + how
  if (k < 0) return ""
  return substr(code, 1, p - 1) k substr(code, RSTART + RLENGTH - 1)
}

function op_reset(code,    p, rhs, nl) {
  p = index(code, "<=")
  if (!p) return ""
  rhs = trim(substr(code, p + 2))
  sub(/;$/, "", rhs)
  rhs = trim(rhs)
  if (rhs ~ /^[0-9]+'[bBdDhH][0-9a-fA-F_]+$/) {
    nl = literal_change(rhs, 0)
  } else if (rhs ~ /^\{[A-Za-z0-9_+*() -]+\{1'b[01]\}\}$/) {
    nl = rhs
    if (nl ~ /1'b0/) sub(/1'b0/, "1'b1", nl)
    else sub(/1'b1/, "1'b0", nl)
  } else if (rhs == "0") {
    nl = "1"
  } else {
    return ""
  }
  if (nl == "" || nl == rhs) return ""
  return substr(code, 1, p + 1) " " nl ";"
}

function op_cond(code, value,    p, depth, i, c) {
  p = match(code, /(^|[^A-Za-z0-9_])if[ ]*\(/)
  if (!p) return ""
  p = RSTART + RLENGTH
  depth = 1
  for (i = p; i <= length(code); i++) {
    c = substr(code, i, 1)
    if (c == "(") depth++
    if (c == ")") depth--
    if (depth == 0) break
  }
  if (depth != 0) return ""
  if (trim(substr(code, p, i - p)) == value) return ""
  return substr(code, 1, p - 1) value substr(code, i)
}

function mutate(code, variant) {
  if (variant == "eq") return op_eq(code)
  if (variant == "logic") return op_logic(code)
  if (variant == "not") return op_not(code)
  if (variant == "const_up") return op_const(code, 1)
  if (variant == "const_down") return op_const(code, -1)
  if (variant == "index_up") return op_index(code, 1)
  if (variant == "index_down") return op_index(code, -1)
  if (variant == "reset") return in_reset ? op_reset(code) : ""
  if (variant == "cond0") return op_cond(code, "1'b0")
  if (variant == "cond1") return op_cond(code, "1'b1")
  return ""
}

# -----------------------------------------------------------------------------
# Lines
# -----------------------------------------------------------------------------
BEGIN {
  split("eq logic not const_up const_down index_up index_down reset cond0 cond1", variants, " ")
  control_words = "(state|fsm|valid|ready|req|ack|gnt|grant|busy|done|start|count|cnt|slot|frame|" \
                  "(^|_)en($|_)|enable|sel|pend|init|sweep|flip|phase|rst|(^|_)we($|_)|pop|push|" \
                  "full|empty|next|stall|hold|(^|_)op($|_)|cmd|paused|pause|seq|step|last|cycle|hit)"
  in_ports = 0
  in_reset = 0
}

{
  raw = $0
  gsub(/\t/, " ", raw)
  code = raw
  comment = ""
  p = index(code, "//")
  if (p) {
    comment = substr(code, p)
    code = substr(code, 1, p - 1)
  }
  sub(/[ ]+$/, "", code)
  lead = code
  sub(/[^ ].*$/, "", lead)
  body = trim(code)

  # Reset branches
  if (body ~ /if[ ]*\([ ]*(!|~)[ ]*rst/) { in_reset = 1; next }
  if (body ~ /(^|[^A-Za-z0-9_])else([^A-Za-z0-9_]|$)/) in_reset = 0

  # Module header
  if (body ~ /^module /) { in_ports = 1 }
  if (in_ports) { if (body ~ /\);$/) in_ports = 0; next }

  if (body == "") next
  if (body ~ /^(input|output|inout|wire|reg|integer|localparam|parameter|genvar|function|endfunction|task|endtask|generate|endgenerate|endmodule|for |for\(|`)/) next
  if (body ~ /^(begin|end|endcase|default:|else)[ ]*(begin)?[ ]*(:[ ]*[A-Za-z0-9_]+)?$/) next
  if (body ~ /^end else( begin)?$/) next
  if (body ~ /^[A-Za-z_][A-Za-z0-9_]* +(#\(|u_)/) next

  if (body ~ /begin[ ]*:[ ]*g_/) next

  # The update engine and scrubber ports are tied off in this release, so a
  # fault on a line that reads them cannot be seen at any port.
  if (body ~ /(^|[^A-Za-z0-9])(ue|sc)_[A-Za-z0-9_]+/) next

  # Class by the signal assigned, which a continuation line takes from the
  # statement above it, or by the words of a condition
  if (match(body, /^(assign[ ]+)?[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])?[ ]*(<=|=[^=])/)) {
    target_name = body
    sub(/^assign[ ]+/, "", target_name)
    sub(/[^A-Za-z0-9_].*$/, "", target_name)
    named = target_name
  } else if (body ~ /^(if|else if|case)[ ]*\(/ || body ~ /^\}?[ ]*(if|case)/) {
    named = body
  } else {
    named = target_name
  }
  class = "datapath"
  n = split(named, words, /[^A-Za-z0-9_]+/)
  for (w = 1; w <= n; w++) {
    if (tolower(words[w]) ~ control_words) { class = "control"; break }
  }

  if (mode == "list") {
    for (v = 1; v <= 10; v++) {
      # A line of a reset branch takes only the reset flip, and only for
      # control state, because datapath registers are qualified by a valid
      # flag and their reset value is seen at no port.
      if (in_reset && (variants[v] != "reset" || class != "control")) continue
      if (mutate(body, variants[v]) != "") printf "%s\t%d\t%s\t%s\t%s\n", file, NR, class, variants[v], body
    }
  } else if (mode == "apply" && NR == target + 0) {
    changed = mutate(body, variant)
    if (changed == "") { print "variant " variant " does not apply to line " NR > "/dev/stderr"; exit 1 }
    printf "%s\t%s\n", body, changed
  }
}
