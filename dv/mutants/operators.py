import re

# fixed list of fault operators
OPERATORS = (
    "invert_if",
    "drop_not",
    "logic_and_or",
    "bit_and_or",
    "eq_ne",
    "lt_le",
    "gt_ge",
    "add_sub",
    "bool_const",
    "const_bit",
    "drop_term",
    "swap_arms",
)

TOKEN = re.compile(
    r"(?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d[\d_]*)"
    r"|(?P<name>[`$]?[A-Za-z_][A-Za-z0-9_$]*)"
    r"|(?P<op>===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\*\*|[-+*/%<>!~&|^?:=(){}\[\],;.#@])"
    r"|(?P<space>\s+)"
)

OPEN = {"(": ")", "[": "]", "{": "}"}
CLOSE = {")", "]", "}"}
BINARY_BEFORE = {"number", "name"}
UNARY = ("~", "!", "-", "+", "&", "|", "^", "~&", "~|", "~^", "^~")

# precedence of the binary operators, higher binds tighter
LEVEL = {
    "**": 9,
    "*": 8, "/": 8, "%": 8,
    "+": 7, "-": 7,
    "<<": 6, ">>": 6, "<<<": 6, ">>>": 6,
    "<": 5, "<=": 5, ">": 5, ">=": 5,
    "==": 4, "!=": 4, "===": 4, "!==": 4,
    "&": 3,
    "^": 2, "~^": 2, "^~": 2,
    "|": 1,
    "&&": 0,
    "||": -1,
}


class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)
        self.binary = False
        self.depth = 0
        self.in_index = False
        self.in_count = False


def tokenize(text, offset=0):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if match is None:
            raise ValueError(f"cannot read {text[position:]!r}")
        if match.lastgroup != "space":
            tokens.append(Token(match.lastgroup, match.group(), offset + position))
        position = match.end()

    # binary or unary, bracket depth, index and replication count
    stack = []
    previous = None
    for token in tokens:
        token.depth = len(stack)
        token.in_index = "[" in stack
        if token.kind == "op" and token.text in ("&", "|", "^", "~&", "~|", "~^", "^~", "+", "-"):
            token.binary = previous is not None and (previous.kind in BINARY_BEFORE or previous.text in CLOSE)
        elif token.kind == "op" and token.text in LEVEL:
            token.binary = True
        if token.text in OPEN:
            stack.append(token.text)
        elif token.text in CLOSE and stack:
            stack.pop()
        previous = token
    for index, token in enumerate(tokens):
        # {N{...}}: N is a count, never mutated
        if token.text != "{" or index == 0:
            continue
        close = match_close(tokens, index)
        if close is None or close + 1 >= len(tokens) or tokens[close + 1].text != "}":
            continue
        outer = matching_open(tokens, close + 1)
        count = tokens[outer + 1 : index] if outer is not None else []
        if count and all(inner.text != "," for inner in count):
            for inner in count:
                inner.in_count = True
    return tokens


def match_close(tokens, index):
    want = OPEN[tokens[index].text]
    depth = 0
    for position in range(index, len(tokens)):
        text = tokens[position].text
        if text in OPEN:
            depth += 1
        elif text in CLOSE:
            depth -= 1
            if depth == 0:
                return position if text == want else None
    return None


def operand_end(tokens, index):
    """Index after the primary that starts at `index` (unary operators included)."""
    while index < len(tokens) and tokens[index].kind == "op" and not tokens[index].binary and tokens[
        index
    ].text in UNARY:
        index += 1
    if index >= len(tokens):
        return None
    token = tokens[index]
    if token.text in OPEN:
        close = match_close(tokens, index)
        if close is None:
            return None
        index = close + 1
    elif token.kind in ("name", "number"):
        index += 1
    else:
        return None
    while index < len(tokens) and tokens[index].text in ("[", "("):
        close = match_close(tokens, index)
        if close is None:
            return None
        index = close + 1
    return index


def matching_open(tokens, index):
    depth = 0
    for position in range(index, -1, -1):
        text = tokens[position].text
        if text in CLOSE:
            depth += 1
        elif text in OPEN:
            depth -= 1
            if depth == 0:
                return position
    return None


def operand_start(tokens, end):
    """Index of the first token of the primary that ends just before `end`."""
    index = end - 1
    while index >= 0 and tokens[index].text in CLOSE:
        opening = matching_open(tokens, index)
        if opening is None:
            return None
        if tokens[index].text == "}" or (
            tokens[index].text == ")" and (opening == 0 or tokens[opening - 1].kind != "name")
        ):
            index = opening
            break
        index = opening - 1
    if index < 0:
        return None
    if tokens[index].text not in OPEN and tokens[index].kind not in ("name", "number"):
        return None
    while index > 0 and tokens[index - 1].kind == "op" and not tokens[index - 1].binary and tokens[
        index - 1
    ].text in UNARY:
        index -= 1
    return index


def constant_value(text):
    match = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if match:
        size, signed, base, digits = match.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        width = int(size) if size else 32
        return value, width, f"{size}'{signed}{base}", radix, len(digits.replace("_", ""))
    if re.fullmatch(r"\d[\d_]*", text):
        value = int(text.replace("_", ""))
        return value, max(value.bit_length(), 1), "", 10, 1
    return None


def format_constant(value, prefix, radix, digits):
    text = {2: format(value, "b"), 8: format(value, "o"), 10: str(value), 16: format(value, "x")}[radix]
    return prefix + (text if radix == 10 else text.zfill(digits))


def sites(text, spans, choose_bit):
    """Every (operator, start, end, replacement) that applies inside the spans.

    `spans` are (start, end, kind) with kind "cond" for an if condition and
    "expr" for a right-hand side; `choose_bit(width)` picks the bit that
    const_bit flips."""
    found = []
    for span_start, span_end, kind in spans:
        tokens = tokenize(text[span_start:span_end], span_start)
        if kind == "cond":
            found.append(("invert_if", span_start, span_end, f"!({text[span_start:span_end]})"))
        for index, token in enumerate(tokens):
            if token.in_index or token.in_count:
                continue
            op = token.text
            if token.kind == "op" and op in ("~", "!") and not token.binary:
                found.append(("drop_not", token.start, token.end, ""))
            if op in ("&&", "||"):
                found.append(("logic_and_or", token.start, token.end, "||" if op == "&&" else "&&"))
            if op in ("&", "|") and token.binary:
                found.append(("bit_and_or", token.start, token.end, "|" if op == "&" else "&"))
            if op in ("==", "!="):
                found.append(("eq_ne", token.start, token.end, "!=" if op == "==" else "=="))
            if op in ("<", "<="):
                found.append(("lt_le", token.start, token.end, "<=" if op == "<" else "<"))
            if op in (">", ">="):
                found.append(("gt_ge", token.start, token.end, ">=" if op == ">" else ">"))
            if op in ("+", "-") and token.binary:
                found.append(("add_sub", token.start, token.end, "-" if op == "+" else "+"))
            if token.kind == "number":
                if op in ("1'b1", "1'b0"):
                    found.append(("bool_const", token.start, token.end, "1'b0" if op == "1'b1" else "1'b1"))
                else:
                    parsed = constant_value(op)
                    if parsed is not None:
                        value, width, prefix, radix, digits = parsed
                        flipped = value ^ (1 << choose_bit(min(width, 32)))
                        found.append(
                            ("const_bit", token.start, token.end, format_constant(flipped, prefix, radix, digits))
                        )
            if op in ("&", "|", "&&", "||") and token.binary:
                found.extend(drop_term_sites(tokens, index))
            if op == "?":
                found.extend(swap_arm_sites(text, tokens, index))
    return found


def drop_term_sites(tokens, index):
    """Drop the operand right of the operator, or the one left of it."""
    op = tokens[index].text
    level = LEVEL[op]
    found = []
    right_end = operand_end(tokens, index + 1)
    if right_end is not None:
        after = tokens[right_end] if right_end < len(tokens) else None
        if after is None or after.text in CLOSE or after.text in (";", "?", ":", ",") or (
            after.text in LEVEL and after.binary and LEVEL[after.text] <= level
        ):
            start = tokens[index - 1].end if index > 0 else tokens[index].start
            found.append(("drop_term", start, tokens[right_end - 1].end, ""))
    left_start = operand_start(tokens, index)
    if left_start is not None:
        before = tokens[left_start - 1] if left_start > 0 else None
        if before is None or before.text in OPEN or before.text in ("?", ":", ",") or (
            before.text in LEVEL and before.binary and LEVEL[before.text] < level
        ):
            right = tokens[index + 1].start if index + 1 < len(tokens) else tokens[index].end
            found.append(("drop_term", tokens[left_start].start, right, ""))
    return found


def swap_arm_sites(text, tokens, index):
    depth = tokens[index].depth
    nested = 0
    colon = None
    for position in range(index + 1, len(tokens)):
        token = tokens[position]
        if token.depth < depth:
            return []
        if token.depth != depth:
            continue
        if token.text == "?":
            nested += 1
        elif token.text == ":":
            if nested == 0:
                colon = position
                break
            nested -= 1
    if colon is None or colon == index + 1:
        return []
    end = len(tokens)
    for position in range(colon + 1, len(tokens)):
        token = tokens[position]
        if token.depth < depth or (token.depth == depth and token.text in (";", ",") + tuple(CLOSE)):
            end = position
            break
    if end == colon + 1:
        return []
    first = text[tokens[index + 1].start : tokens[colon - 1].end]
    second = text[tokens[colon + 1].start : tokens[end - 1].end]
    if first == second:
        return []
    if "?" in second:
        second = f"({second})"
    start = tokens[index + 1].start
    stop = tokens[end - 1].end
    return [("swap_arms", start, stop, f"{second} : {first}")]
