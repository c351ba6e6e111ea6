#!/usr/bin/env python3
"""Find and apply one-line RTL faults for the mutant runs.

  mutate.py candidates FILE...          lines that some operator can change, with their class
  mutate.py operators FILE LINE         operators that apply to one line, in the fixed order
  mutate.py apply FILE LINE OPERATOR    the line as the operator changes it
  mutate.py patch FILE LINE OLD NEW     replace the line, which must still read OLD (or, moved, stand once)
"""

import re
import sys

OPERATORS = [
    "invert_condition",
    "swap_equality",
    "swap_relation",
    "swap_add_sub",
    "swap_and_or",
    "constant_plus_one",
    "constant_zero",
    "drop_reset_assignment",
    "stick_enable",
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|busy|enable|_en\b|\ben\b|count|cnt|credit|last|sof|eof|rst|reset|err|bad|"
    r"full|empty|ptr|head|tail|req|ack|grant|stall|flush|commit|issue|done|start|stop|sleep|"
    r"pending|mode|linear|slot|frame|q(accept|deny|active)|irq|event|timer|gap|sel\b|select|lock|"
    r"hold|fill|drop|inject|\bwe\b|\bre\b|push|pop|found|hit|match|flag|row|col|index|addr|phase|"
    r"open|active|armed|fired",
    re.IGNORECASE,
)
# compares and logical operators decide, so a line holding one counts as control logic
DECISION = re.compile(r"==|!=|&&|\|\||(?<![<=])[<>](?![<>])|>=")
SKIP_START = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|parameter|localparam|typedef|import|"
    r"module|endmodule|genvar|generate|endgenerate|function|endfunction|task|endtask|struct|enum|"
    r"package|endpackage|case|endcase|default:|unique|priority|`|for\b)"
)
SVA = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|disable iff)\b|\$past|\$rose|"
                 r"\$fell|\$stable|\|->|\|=>|##")
LITERAL = re.compile(r"(?<![\w'$])(\d+)?'([sS]?[dDhHbB])([0-9a-fA-F_]+)|(?<![\w'$.])(\d+)(?![\w'.])")
RESET_IF = re.compile(r"\bif\s*\(\s*!\s*\w*rst\w*\s*\)")


def code_part(line):
    return line.split("//", 1)[0]


def bracket_depths(text):
    depth, depths = 0, []
    for char in text:
        if char == "[":
            depth += 1
        depths.append(depth)
        if char == "]":
            depth -= 1
    return depths


def matching_paren(text, open_index):
    depth = 0
    for index in range(open_index, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def find_if(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = matching_paren(code, open_index)
    if close_index is None:
        return None
    return open_index, close_index


def assignment_end(code):
    # the end of a nonblocking assignment's left-hand side, so that its <= is not read as a compare
    match = re.match(r"^\s*[\w.\[\]:+\-' ]+?\s*<=", code)
    return match.end() if match else 0


def replace_first(line, pattern, replacement, start=0, skip_brackets=False):
    code = code_part(line)
    depths = bracket_depths(code)
    for match in re.finditer(pattern, code):
        if match.start() < start:
            continue
        if skip_brackets and depths[match.start()] > 0:
            continue
        new = replacement(match) if callable(replacement) else replacement
        if new is None:
            continue
        return line[:match.start()] + new + line[match.end():]
    return None


def bump(match, to_zero):
    if match.group(4) is not None:
        value = int(match.group(4))
        if to_zero:
            return None if value == 0 else "0"
        return str(value + 1)
    size, base, digits = match.group(1) or "", match.group(2), match.group(3).replace("_", "")
    radix = {"d": 10, "h": 16, "b": 2}[base[-1].lower()]
    value = int(digits, radix)
    if to_zero:
        return None if value == 0 else f"{size}'{base}0"
    value += 1
    if size and value >= 1 << int(size):
        return None
    text = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[radix]
    return f"{size}'{base}{text}"


def in_reset_branch(lines, index):
    for back in range(index - 1, max(-1, index - 12), -1):
        text = code_part(lines[back])
        if RESET_IF.search(text):
            return True
        if re.search(r"\belse\b|\balways", text):
            return False
    return False


def apply(lines, index, operator):
    line = lines[index].rstrip("\n")
    code = code_part(line)
    if operator == "invert_condition":
        found = find_if(code)
        if not found or RESET_IF.search(code):
            return None
        first, last = found
        return line[:first + 1] + "!(" + line[first + 1:last] + ")" + line[last:]
    if operator == "swap_equality":
        return replace_first(line, r"(?<![=!<>])(==|!=)(?!=)", lambda m: "!=" if m.group(1) == "==" else "==")
    if operator == "swap_relation":
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        return replace_first(line, r"(?<![<>=\-|])(<=|>=|<|>)(?![<>=])",
                             lambda m: swap[m.group(1)], start=assignment_end(code), skip_brackets=True)
    if operator == "swap_add_sub":
        return replace_first(line, r"(?<=[\w)\]'] )([+\-])(?= [\w(])",
                             lambda m: "-" if m.group(1) == "+" else "+", skip_brackets=True)
    if operator == "swap_and_or":
        swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
        return replace_first(line, r"(?<![&|^~])(&&|\|\||&|\|)(?![&|=>])", lambda m: swap[m.group(1)])
    if operator == "constant_plus_one":
        return replace_first(line, LITERAL, lambda m: bump(m, False), start=assignment_end(code),
                             skip_brackets=True)
    if operator == "constant_zero":
        new = replace_first(line, LITERAL, lambda m: bump(m, True), start=assignment_end(code),
                            skip_brackets=True)
        if new is None:
            new = replace_first(line, r"'1\b", "'0", start=assignment_end(code))
        return new
    if operator == "drop_reset_assignment":
        if re.match(r"^\s*[\w.\[\]]+\s*<=\s*[^;]+;\s*$", code) and in_reset_branch(lines, index):
            return ""
        return None
    if operator == "stick_enable":
        found = find_if(code)
        if not found or RESET_IF.search(code) or not re.search(r"\bif\s*\(", code):
            return None
        first, last = found
        if line[first + 1:last].strip() == "1'b1":
            return None
        return line[:first + 1] + "1'b1" + line[last:]
    raise SystemExit(f"unknown operator {operator}")


def operators(lines, index):
    return [op for op in OPERATORS if apply(lines, index, op) not in (None, lines[index].rstrip("\n"))]


def candidates(path):
    lines = open(path).read().split("\n")
    in_assertions = False
    in_declaration = False
    for index, line in enumerate(lines):
        code = code_part(line)
        # type and constant declarations that run over several lines
        if re.match(r"^\s*(typedef|localparam|parameter)\b", code) and ";" not in code:
            in_declaration = True
        if in_declaration:
            in_declaration = ";" not in code
            continue
        if re.match(r"^\s*//\s*assert", line) or SVA.search(code):
            in_assertions = True
        if re.match(r"^\s*`ifn?def\s+SYNTHESIS", line) or re.match(r"^\s*`ifndef\s+VERILATOR", line):
            in_assertions = True
        if re.match(r"^\s*endmodule", line):
            in_assertions = False
        if in_assertions or not code.strip() or SKIP_START.match(code) or "@(" in code:
            continue
        ops = operators(lines, index)
        if not ops:
            continue
        # by the signal assigned where there is one, else by the whole line
        target = re.match(r"^\s*(?:assign\s+)?([\w.]+)[\w.\[\]:+\-' ]*?\s*(?:<=|=)(?!=)", code)
        named = target.group(1) if target else code
        decision = DECISION.search(code[target.end():] if target else code)
        control = bool(CONTROL_WORDS.search(named)) or bool(decision) or re.search(r"\bif\s*\(", code) \
            or bool(set(ops) & {"drop_reset_assignment", "stick_enable"})
        print(f"{path}\t{index + 1}\t{'control' if control else 'data'}")


def main(argv):
    if len(argv) >= 2 and argv[0] == "candidates":
        for path in argv[1:]:
            candidates(path)
    elif len(argv) == 3 and argv[0] == "operators":
        lines = open(argv[1]).read().split("\n")
        print("\n".join(operators(lines, int(argv[2]) - 1)))
    elif len(argv) == 4 and argv[0] == "apply":
        lines = open(argv[1]).read().split("\n")
        new = apply(lines, int(argv[2]) - 1, argv[3])
        if new is None:
            raise SystemExit(f"{argv[3]} does not apply to {argv[1]}:{argv[2]}")
        print(new)
    elif len(argv) == 5 and argv[0] == "patch":
        path, number, old, new = argv[1], int(argv[2]), argv[3], argv[4]
        lines = open(path).read().split("\n")
        # a line that moved is found by its text, as long as it stands once in the file
        if number > len(lines) or lines[number - 1] != old:
            places = [index + 1 for index, text in enumerate(lines) if text == old]
            if len(places) != 1:
                raise SystemExit(f"{path}:{number} no longer reads the drawn line")
            number = places[0]
        lines[number - 1] = new
        open(path, "w").write("\n".join(lines))
    else:
        raise SystemExit(__doc__)


if __name__ == "__main__":
    main(sys.argv[1:])
