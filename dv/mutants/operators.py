"""The fixed list of one-line fault operators and the logic-line filter."""

import re

# Lines that are never drawn
SKIP_START = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|byte|int|integer|shortint|longint|localparam|"
    r"parameter|typedef|import|export|module|endmodule|package|endpackage|function|endfunction|task|"
    r"endtask|genvar|struct|union|enum|for|foreach|while|repeat|case|casez|unique|priority|begin|end|"
    r"else\s*$|else\s+begin|default\s*:\s*begin|always|initial|final|generate|endgenerate|"
    r"`|\.|#|\)|assert|assume|cover|property|endproperty|sequence|endsequence)\b"
)
SKIP_ANYWHERE = re.compile(r"\$(display|error|fatal|warning|info|write|finish|stop)|KSC_ASSERT|\bassert\b|"
                           r"begin\s*:\s*gen_")
TYPED_DECLARATION = re.compile(r"^\s*(\w+::)?\w+_t\b")
INSTANCE = re.compile(r"^\s*\w+\s+(#\s*\(|u_\w+\s*\()")

OPERAND = r"(?:[A-Za-z_][\w.]*(?:\[[^\]\[]*\])*|\d+'[sS]?[bBdDhHoO][0-9a-fA-FxXzZ_]+|\w+'\([^()]*\)|\d+)"
CONDITION = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(")


def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def is_logic_line(line):
    text = strip_comment(line)
    if not text.strip():
        return False
    if SKIP_START.match(text) and not CONDITION.match(text):
        return False
    if SKIP_ANYWHERE.search(text) or TYPED_DECLARATION.match(text) or INSTANCE.match(text):
        return False
    return True


def _closing(text, start):
    """Index of the bracket that closes text[start]."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    depth = 0
    for index in range(start, len(text)):
        if text[index] in pairs:
            depth += 1
        elif text[index] in pairs.values():
            depth -= 1
            if depth == 0:
                return index
    return -1


def regions(line):
    """(start, end) spans of the line that a fault may touch: conditions and
    right-hand sides, never the target of an assignment."""
    text = strip_comment(line)
    spans = []
    position = 0
    match = CONDITION.match(text)
    if match:
        open_index = match.end() - 1
        close_index = _closing(text, open_index)
        if close_index < 0:
            return [(open_index, len(text))]
        spans.append((open_index, close_index + 1))
        position = close_index + 1
    item = re.match(r"\s*[\w']+(\s*,\s*[\w']+)*\s*:(?!:)", text[position:])
    if item and not match and "?" not in text[: position + item.end()]:
        position += item.end()
    depth = 0
    index = position
    while index < len(text):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "<" and text[index:index + 2] == "<=":
            spans.append((index + 2, len(text)))
            return spans
        elif depth == 0 and char == "=" and text[index - 1] not in "=!<>" and text[index + 1:index + 2] != "=":
            spans.append((index + 1, len(text)))
            return spans
        index += 1
    if not match:
        spans.append((position, len(text)))
    return spans


def _binary(text, index):
    before = text[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def _sites(line, pattern, replacement, check=None):
    found = []
    for start, end in regions(line):
        for match in re.finditer(pattern, line[start:end]):
            begin = start + match.start()
            finish = start + match.end()
            if check and not check(line, begin, finish):
                continue
            new = replacement(match) if callable(replacement) else replacement
            found.append(line[:begin] + new + line[finish:])
    return found


def swap_equality(line):
    return _sites(line, r"(?<![=!<>])(==|!=)(?!=)", lambda m: "!=" if m.group(1) == "==" else "==")


def swap_less(line):
    return _sites(line, r"(?<![<=])<(=?)(?![<=])", lambda m: "<" if m.group(1) else "<=",
                  lambda text, begin, end: _binary(text, begin))


def swap_greater(line):
    return _sites(line, r"(?<![>=\-])>(=?)(?![>=])", lambda m: ">" if m.group(1) else ">=",
                  lambda text, begin, end: _binary(text, begin) and text[begin - 1] != ">")


def _in_part_select(text, index):
    """True inside [a:b], where a changed bound only changes the width."""
    opening = text.rfind("[", 0, index)
    closing = text.find("]", index)
    return opening >= 0 and closing >= 0 and "]" not in text[opening:index] and ":" in text[opening:closing]


def _in_cast_width(text, index):
    """True inside the width of a cast such as (W + 1)'(x)."""
    depth = 0
    for position in range(index, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            if depth == 0:
                return text[position + 1:position + 2] == "'"
            depth -= 1
    return False


def swap_add(line):
    return _sites(line, r"(?<![+\-])([+\-])(?![+\-:>=])", lambda m: "-" if m.group(1) == "+" else "+",
                  lambda text, begin, end: _binary(text, begin) and not _in_part_select(text, begin)
                  and not _in_cast_width(text, begin))


def swap_and_or(line):
    logical = _sites(line, r"(&&|\|\|)", lambda m: "||" if m.group(1) == "&&" else "&&")
    bitwise = _sites(line, r"(?<![&|~^])([&|])(?![&|=])", lambda m: "|" if m.group(1) == "&" else "&",
                     lambda text, begin, end: _binary(text, begin))
    return logical + bitwise


def xor_to_or(line):
    return _sites(line, r"(?<![~^])\^(?![~^])", "|", lambda text, begin, end: _binary(text, begin))


def swap_shift(line):
    return _sites(line, r"(?<![<>])(<<|>>)(?![<>=])", lambda m: ">>" if m.group(1) == "<<" else "<<")


def invert_condition(line):
    match = CONDITION.match(strip_comment(line))
    if not match:
        return []
    open_index = match.end() - 1
    close_index = _closing(line, open_index)
    if close_index < 0:
        return []
    return [line[:open_index] + "(!" + line[open_index:close_index + 1] + ")" + line[close_index + 1:]]


def drop_negation(line):
    return _sites(line, r"(?<![!=~&|^])[!~](?![=&|^])", "")


def flip_constant(line):
    table = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
    return _sites(line, r"(?<![\w'])(1'b[01]|'[01])(?!\w)", lambda m: table[m.group(1)])


def drop_or_term(line):
    found = []
    for start, end in regions(line):
        for match in re.finditer(r"\s*\|\|\s*(!?" + OPERAND + r"|!?\([^()]*\))", line[start:end]):
            found.append(line[:start + match.start()] + line[start + match.end():])
    return found


def bound_off_by_one(line):
    found = []
    for start, end in regions(line):
        for match in re.finditer(r"(?<![<>=!])(==|!=|<=|>=|<|>)(?![<>=])\s*(" + OPERAND + r")(?![\w'(\[.])",
                                 line[start:end]):
            begin = start + match.start()
            if match.group(1) in "<>" and not _binary(line, begin):
                continue
            bound_start = start + match.start(2)
            bound_end = start + match.end(2)
            found.append(line[:bound_start] + "(" + line[bound_start:bound_end] + " + 1'b1)" + line[bound_end:])
    return found


def swap_ternary(line):
    return _sites(line, r"\?\s*(" + OPERAND + r")\s*:\s*(" + OPERAND + r")(?=\s*[;),])",
                  lambda m: "? " + m.group(2) + " : " + m.group(1))


# The fixed list, in a fixed order
OPERATORS = [
    ("eq-ne", swap_equality),
    ("lt-le", swap_less),
    ("gt-ge", swap_greater),
    ("add-sub", swap_add),
    ("and-or", swap_and_or),
    ("xor-or", xor_to_or),
    ("shift", swap_shift),
    ("invert-if", invert_condition),
    ("drop-not", drop_negation),
    ("const", flip_constant),
    ("drop-or-term", drop_or_term),
    ("bound-plus-1", bound_off_by_one),
    ("swap-ternary", swap_ternary),
]


def mutations(line):
    """Every (operator, new line) that the fixed list allows on a logic line."""
    if not is_logic_line(line):
        return []
    found = []
    for name, operator in OPERATORS:
        for new in operator(line):
            if new != line:
                found.append((name, new))
    return found
