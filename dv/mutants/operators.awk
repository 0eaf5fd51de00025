# Mutation operators

function trim(text) {
  sub(/^[ \t]+/, "", text)
  sub(/[ \t]+$/, "", text)
  return text
}

function replace_first(text, old, new,    at) {
  at = index(text, old)
  if (at == 0) {
    return text
  }
  return substr(text, 1, at - 1) new substr(text, at + length(old))
}

function is_condition(code) {
  return code ~ /^(end )?(else )?if \(/
}

# Apply one operator to the code part of a line
function mutate(operator, code,    at, close_at, position, tail) {
  if (operator == "eq_to_ne") return replace_first(code, " == ", " != ")
  if (operator == "ne_to_eq") return replace_first(code, " != ", " == ")
  if (operator == "lt_to_le") return replace_first(code, " < ", " <= ")
  if (operator == "gt_to_ge") return replace_first(code, " > ", " >= ")
  if (operator == "ge_to_gt") return replace_first(code, " >= ", " > ")
  if (operator == "le_to_lt") {
    return is_condition(code) ? replace_first(code, " <= ", " < ") : code
  }
  if (operator == "add_to_sub") return replace_first(code, " + ", " - ")
  if (operator == "sub_to_add") return replace_first(code, " - ", " + ")
  if (operator == "and_to_or") return replace_first(code, " & ", " | ")
  if (operator == "or_to_and") return replace_first(code, " | ", " & ")
  if (operator == "land_to_lor") return replace_first(code, " && ", " || ")
  if (operator == "lor_to_land") return replace_first(code, " || ", " && ")
  if (operator == "zero_to_one") return replace_first(code, "1'b0", "1'b1")
  if (operator == "one_to_zero") return replace_first(code, "1'b1", "1'b0")
  if (operator == "reset_stuck") return replace_first(code, "'d0", "'d1")
  if (operator == "invert_condition") {
    at = index(code, "if (")
    close_at = 0
    for (position = length(code); position > at + 3; position--) {
      if (substr(code, position, 1) == ")") {
        close_at = position
        break
      }
    }
    if (at == 0 || close_at == 0) return code
    return substr(code, 1, at + 3) "!(" substr(code, at + 4, close_at - at - 4) "))" substr(code, close_at + 1)
  }
  if (operator == "drop_term") {
    if (!match(code, / \+ [A-Za-z0-9_`'.]+(\[[^]]*\])?/)) return code
    tail = substr(code, RSTART + RLENGTH, 1)
    if (tail != "" && tail != " " && tail != ";" && tail != ")" && tail != "}") return code
    return substr(code, 1, RSTART - 1) substr(code, RSTART + RLENGTH)
  }
  return code
}

function split_comment(line) {
  comment_at = index(line, "//")
  if (comment_at == 0) {
    line_code = line
    line_comment = ""
  } else {
    line_code = substr(line, 1, comment_at - 1)
    line_comment = substr(line, comment_at)
  }
}

BEGIN {
  operator_count = split("eq_to_ne ne_to_eq lt_to_le gt_to_ge ge_to_gt le_to_lt add_to_sub sub_to_add " \
    "and_to_or or_to_and land_to_lor lor_to_land zero_to_one one_to_zero reset_stuck invert_condition drop_term",
    operators, " ")
  declaration = "^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|" \
    "function|endfunction|task|endtask|generate|endgenerate|always|initial)([^A-Za-z0-9_]|$)|^[`.()]"
  control = "(^|[^A-Za-z])(if|case)[ (]|state|valid|ready|_en[^a-z]|enable|busy|done|stall|hold|count|ptr|" \
    "req|ack|halt|trap|credit|full|empty|grant|sel|start|stop|last|first|err|flag|mode|drain|squash|" \
    "epoch|pending|commit|resume|skip|reset|rst_n"
}

FNR == 1 {
  in_block = 0
}

# List each statement that an operator changes
mode == "scan" {
  line = trim($0)
  gsub(/\t/, " ", line)

  # Skip block comments
  if (in_block) {
    if (index(line, "*/")) in_block = 0
    next
  }
  if (line ~ /^\/\*/) {
    if (!index(line, "*/")) in_block = 1
    next
  }

  # Keep statements only
  split_comment(line)
  code = trim(line_code)
  if (code == "" || code ~ declaration) next

  # List the operators that change it
  found = ""
  for (i = 1; i <= operator_count; i++) {
    if (mutate(operators[i], code) != code) {
      found = found (found == "" ? "" : ",") operators[i]
    }
  }
  if (found == "") next
  class = (code ~ control) ? "control" : "datapath"
  printf "%s\t%d\t%s\t%s\t%s\n", FILENAME, FNR, class, found, line
}

# Rewrite each line with the named operator
mode == "apply" {
  split_comment($0)
  code = mutate(operator, line_code)
  print code line_comment
}
