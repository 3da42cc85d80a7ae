# Mutation operators

import re

SKIP_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "genvar", "input", "output",
    "inout", "parameter", "localparam", "typedef", "import", "module", "endmodule",
    "function", "endfunction", "task", "endtask", "package", "endpackage", "struct",
    "enum", "always_ff", "always_comb", "always_latch", "always", "initial", "final",
    "begin", "end", "endcase", "default", "generate", "endgenerate", "for", "foreach",
    "while", "case", "casez", "unique", "unique0", "priority", "assert", "assume",
    "cover", "property", "sequence", "automatic", "else", "endproperty", "endsequence",
}
SKIP_TEXT = re.compile(r"\bassert\b|\bassume\b|\bcover\b|\$error|\$fatal|\$display|\$warning|"
                       r"disable iff|FA_ASSERT|FA_COVER|\$bits|\$clog2")
TYPED_DECLARATION = re.compile(r"^\s*(\w+::)?\w+_[te](\s*\[[^\]]*\])*\s+\w+\s*(\[[^\]]*\]\s*)*[;,=]")
PARAMETER_CONNECTION = re.compile(r"^\s*\.[A-Z]\w*\s*\(")
ENUM_MEMBER = re.compile(r"^\s*[A-Z][A-Z0-9_]*\s*=\s*[^;=]+,?\s*$")
CONTROL_NAME = re.compile(r"(valid|ready|enable|\ben\b|_en\b|_en_|\bwe\b|_we\b|we_|req|push|pop|"
                          r"busy|start|done|grant|sel|hit|err|clear|load|take|accept|fire|stall|"
                          r"guard|full|empty|flush|kill|ack|state|count|credit|ptr|head|tail|"
                          r"init|pending|lock|wait|settle)", re.IGNORECASE)
STUCK_NAME = re.compile(r"(valid|ready|_en\b|_en_|enable|_we\b|we_|req|push|pop|busy|start|done|"
                        r"grant|hit|clear|load|take|accept|fire|stall|guard|full|empty|flush|kill|"
                        r"ack|pending)", re.IGNORECASE)
INDEX = r"(?:\s*\[(?:[^\[\]]|\[[^\]]*\])*\])*"
LVALUE = r"[A-Za-z_]\w*" + INDEX + r"(?:\.\w+" + INDEX + r")*"
ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?)(" + LVALUE + r")(\s*(?:<=|=)(?!=)\s*)(.+?)(\s*;\s*)$")
LEFT_SIDE = re.compile(r"^\s*(?:assign\s+)?(" + LVALUE + r")\s*(?:<=|=)(?!=)")
IF_START = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(")
SIZED = re.compile(r"(\d+)'([dhb])([0-9a-fA-F_]+)")
DECIMAL = re.compile(r"(?<![\w'$.])(\d+)(?![\w'.])")


def code_of(text):
    return text.split("//", 1)[0].rstrip()


def masked(code):
    """Positions inside brackets, strings or braces of a replication are not mutated."""
    mask = [False] * len(code)
    depth = 0
    quoted = False
    for index, char in enumerate(code):
        if char == '"':
            quoted = not quoted
        if char == "[" and not quoted:
            depth += 1
        if depth or quoted:
            mask[index] = True
        if char == "]" and not quoted and depth:
            depth -= 1
    return mask


def assignment_end(code):
    """End of the assignment operator of a statement that starts with its target."""
    if re.match(r"^\s*(if|else|end|case|return|\()\b", code):
        return 0
    mask = masked(code)
    depth = 0
    for index, char in enumerate(code):
        if mask[index]:
            continue
        if char in "({":
            depth += 1
        elif char in ")}":
            depth -= 1
        elif depth == 0 and char == "=" and code[index + 1:index + 2] != "=":
            if index and code[index - 1] in "!=>":
                continue
            return index + 1
    return 0


def skipped(text):
    code = code_of(text).strip()
    if not code or code.startswith("`") or code.startswith("/*") or code.startswith("*"):
        return True
    first = re.split(r"[^\w]", code, maxsplit=1)[0]
    if first in SKIP_WORDS and not code.startswith("else if") and not code.startswith("end else if"):
        return True
    if SKIP_TEXT.search(code) or TYPED_DECLARATION.match(code) or PARAMETER_CONNECTION.match(code):
        return True
    # Skip enum members, which are declarations and mostly collide with a neighbour when changed
    if ENUM_MEMBER.match(code):
        return True
    if re.match(r"^[\w\s,]*:\s*(begin)?$", code) or code.endswith(":"):
        return True
    if re.search(r"\brst_n\w*|\bbegin\s*:\s*g_", code):
        return True
    return False


def line_class(text):
    code = code_of(text)
    if IF_START.match(code) or re.search(r"\b(if|case)\b", code):
        return "control"
    match = LEFT_SIDE.match(code)
    name = match.group(1) if match else ""
    return "control" if CONTROL_NAME.search(name) else "data"


def _matching_paren(code, start):
    depth = 0
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def _invert_condition(code):
    match = IF_START.match(code)
    if not match:
        return []
    close = _matching_paren(code, match.end() - 1)
    if close < 0:
        return []
    condition = code[match.end():close]
    return [code[:match.end()] + "!(" + condition + ")" + code[close:]]


def _token_sites(code, pattern, start=0):
    mask = masked(code)
    return [m for m in re.finditer(pattern, code) if m.start() >= start and not mask[m.start()]]


def _replace(code, match, text):
    return code[:match.start()] + text + code[match.end():]


def _swap_equality(code):
    swap = {"==": "!=", "!=": "=="}
    return [_replace(code, m, swap[m.group()]) for m in _token_sites(code, r"(?<![=!<>])(==|!=)(?!=)")]


def _swap_relational(code):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    start = assignment_end(code)
    sites = _token_sites(code, r"(?<![<>=\-|!])(<=|>=|<|>)(?![<>=])", start)
    return [_replace(code, m, swap[m.group()]) for m in sites]


def _swap_and_or(code):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    sites = _token_sites(code, r"(?<![&|~^])(&&|\|\||&|\|)(?![&|=\->])")
    return [_replace(code, m, swap[m.group()]) for m in sites]


def _off_by_one(code):
    mask = masked(code)
    results = []
    sized_spans = []
    for match in SIZED.finditer(code):
        sized_spans.append((match.start(), match.end()))
        if mask[match.start()]:
            continue
        width = int(match.group(1))
        base = {"d": 10, "h": 16, "b": 2}[match.group(2)]
        value = int(match.group(3).replace("_", ""), base)
        changed = value + 1 if value + 1 < (1 << width) else value - 1
        digits = {10: str(changed), 16: format(changed, "x"), 2: format(changed, "b")}[base]
        results.append(_replace(code, match, f"{width}'{match.group(2)}{digits}"))
    for match in DECIMAL.finditer(code):
        inside = any(start <= match.start() < end for start, end in sized_spans)
        if inside or mask[match.start()] or code[:match.start()].rstrip().endswith("#"):
            continue
        results.append(_replace(code, match, str(int(match.group(1)) + 1)))
    return results


def _stuck_enable(code):
    match = ASSIGNMENT.match(code)
    if not match or not STUCK_NAME.search(match.group(2)):
        return []
    prefix, name, operator, value, end = match.groups()
    value = value.strip()
    if re.match(r"^[A-Z][A-Z0-9_]*$", value):
        return []
    same = {"'0": ("'0", "1'b0", "0"), "'1": ("'1", "1'b1")}
    return [prefix + name + operator + stuck + end for stuck in ("'0", "'1") if value not in same[stuck]]


def _swap_mux(code):
    mask = masked(code)
    questions = [i for i, c in enumerate(code) if c == "?" and not mask[i]]
    colons = [i for i, c in enumerate(code) if c == ":" and not mask[i]]
    if len(questions) != 1 or len(colons) != 1 or colons[0] < questions[0] or not code.endswith(";"):
        return []
    question, colon = questions[0], colons[0]
    first = code[question + 1:colon].strip()
    second = code[colon + 1:-1].strip()
    if not first or not second or first == second:
        return []
    return [code[:question + 1] + " " + second + " : " + first + ";"]


def _swap_add_sub(code):
    swap = {"+": "-", "-": "+"}
    sites = _token_sites(code, r"(?<=[\w)\]'])\s*([+-])(?![+\-:=>])")
    results = []
    for match in sites:
        position = match.start(1)
        results.append(code[:position] + swap[match.group(1)] + code[position + 1:])
    return results


def _drop_not(code):
    sites = _token_sites(code, r"!(?!=)|~(?![&|^])")
    return [_replace(code, m, "") for m in sites]


OPERATORS = [
    ("invert_condition", _invert_condition),
    ("swap_equality", _swap_equality),
    ("swap_relational", _swap_relational),
    ("swap_and_or", _swap_and_or),
    ("off_by_one", _off_by_one),
    ("stuck_enable", _stuck_enable),
    ("swap_mux", _swap_mux),
    ("swap_add_sub", _swap_add_sub),
    ("drop_not", _drop_not),
]


def candidates(text):
    if skipped(text):
        return []
    code = code_of(text)
    found = []
    for name, operator in OPERATORS:
        for new in operator(code):
            if new.strip() != code.strip():
                found.append((name, new))
    return found


def applicable(text):
    return bool(candidates(text))


def file_lines(lines):
    """Numbers of the lines that can take a fault, leaving out assertions and
    text that synthesis never reads."""
    numbers = []
    skip_depth = 0
    conditional_depth = 0
    open_parens = 0
    in_comment = False
    for number, text in enumerate(lines, 1):
        code = code_of(text)
        stripped = code.strip()
        if in_comment:
            if "*/" in code:
                in_comment = False
            continue
        if stripped.startswith("/*") and "*/" not in stripped:
            in_comment = True
            continue
        if re.match(r"^`if(n)?def\b", stripped):
            conditional_depth += 1
            if skip_depth == 0 and re.match(r"^`ifndef\s+SYNTHESIS\b", stripped):
                skip_depth = conditional_depth
            continue
        if re.match(r"^`endif\b", stripped):
            if skip_depth == conditional_depth:
                skip_depth = 0
            conditional_depth -= 1
            continue
        if skip_depth:
            continue
        if open_parens > 0:
            open_parens += code.count("(") - code.count(")")
            continue
        if SKIP_TEXT.search(code):
            open_parens = code.count("(") - code.count(")")
            continue
        if applicable(text):
            numbers.append(number)
    return numbers


def mutate(text, chooser):
    """Pick one operator, then one place, and return it with the old and new line."""
    found = candidates(text)
    names = sorted({name for name, _ in found}, key=[n for n, _ in OPERATORS].index)
    name = chooser.choice(names)
    new = chooser.choice([new for operator, new in found if operator == name])
    return name, code_of(text).strip(), new.strip()
