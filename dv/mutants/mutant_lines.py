#!/usr/bin/env python3
"""Mutant line candidates and fault choice"""

import random
import re
import sys

TOKEN = re.compile(
    r"\s+|\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xXzZ]|\d[\d_]*|[A-Za-z_][\w$]*|`\w+|\$\w+|\"[^\"]*\""
    r"|<<<|>>>|===|!==|<=|>=|==|!=|&&|\|\||<<|>>|~\^|\^~|~&|~\||\+:|-:|->|\S")

STRONG_CONTROL = re.compile(r"valid|ready|vld|rdy|state|_st$|_st_|busy|full|empty")
CONTROL_NAME = re.compile(
    r"grant|gnt|req|ack|done|pend|stall|hit|match|alloc|free|take|sel|_en$|_en_|^en_|enable|lock|wake|park"
    r"|kill|drop|fire|push|pop|accept|issue|retire|block|wait|conflict|elig|pick|count|cnt|credit|ptr|start"
    r"|avail|room|ok$|_ok_|owner|win|older|hold|respond|done|abort|flush|init|fits|active|touch|merge"
    r"|deliver|present|_(wr|rd)(_q)?$")
DATA_NAME = re.compile(r"addr|data|mask|poison|tag|ecc|syndrome|code|txn|idx|index|word|line|payload|opcode")

CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|casez|casex|while)\s*\(")
DECLARATION = re.compile(r"^\s*(localparam|parameter|input|output|inout|integer|genvar)\b")
SKIP_LINE = re.compile(r"^\s*(module|endmodule|function|endfunction|task|endtask|initial|generate|endgenerate"
                       r"|for\s*\(|`)")
LHS = re.compile(r"^\s*(?:assign\s+|(?:wire|reg)\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?([A-Za-z_]\w*)\s*(.*)$")
PORT = re.compile(r"^\s*\.([A-Za-z_]\w*)\s*\(")
LABEL = re.compile(r"^\s*(?:default|[A-Z_][A-Z0-9_]*(?:\s*,\s*[A-Z_][A-Z0-9_]*)*|\d+'[bdh][\w]+)\s*:(?!:)\s*")

FLAG_SET = re.compile(r"(<=|=)\s*1'b[01]\s*;\s*$")
LEADING = re.compile(r"^\s*((end|begin|else)\b\s*)+")
LOGICAL = re.compile(r"&&|\|\||==|!=|!(?!=)|[<>]")
OPERAND_END = re.compile(r"^([A-Za-z_]\w*|\d.*|'.*|\)|\]|\})$")


def is_operand_end(tok):
    return tok is not None and OPERAND_END.match(tok) is not None


def is_constant(tok):
    return tok is not None and (re.match(r"^(\d.*|'.*|[A-Z][A-Z0-9_]*)$", tok) is not None)


def assigned_name(statement):
    """Return the signal a statement assigns, or None"""
    match = LHS.match(statement)
    if not match:
        return None
    rest = match.group(2)
    depth = 0
    for position, ch in enumerate(rest):
        if ch == "[":
            depth += 1
        elif ch == "]":
            depth -= 1
        elif depth == 0 and not ch.isspace():
            if rest.startswith("<=", position) or (rest.startswith("=", position) and not rest.startswith("==", position)):
                return match.group(1)
            return None
    return None


def classify(name):
    name = name.lower()
    if STRONG_CONTROL.search(name):
        return "control"
    if CONTROL_NAME.search(name) and not DATA_NAME.search(name):
        return "control"
    return "data"


def strip_comment(text):
    out = []
    in_string = False
    for i, ch in enumerate(text):
        if ch == '"':
            in_string = not in_string
        if not in_string and text.startswith("//", i):
            break
        out.append(ch)
    return "".join(out)


def faults(text):
    """Return (name, new_text) for every operator of the fixed list that applies to one line"""
    code = strip_comment(text)
    tail = text[len(code):]
    tokens = TOKEN.findall(code)
    significant = [i for i, t in enumerate(tokens) if not t.isspace()]
    found = []
    paren = 0
    bracket = 0
    assigned = False
    for position, index in enumerate(significant):
        tok = tokens[index]
        prev = tokens[significant[position - 1]] if position > 0 else None
        prev2 = tokens[significant[position - 2]] if position > 1 else None
        nxt = tokens[significant[position + 1]] if position + 1 < len(significant) else None
        if tok == "(":
            paren += 1
        elif tok == ")":
            paren -= 1
        elif tok == "[":
            bracket += 1
        elif tok == "]":
            bracket -= 1

        def swap(replacement, name, index=index):
            mutated = list(tokens)
            mutated[index] = replacement
            found.append((name, "".join(mutated) + tail))

        binary = is_operand_end(prev)
        if bracket > 0:
            # Only a constant bit select is mutated inside brackets
            if tok in ("0", "1") and prev == "[" and nxt == "]" and is_operand_end(prev2):
                swap("1" if tok == "0" else "0", "index %s to %s" % (tok, "1" if tok == "0" else "0"))
            continue
        if tok == "<=" and paren == 0 and not assigned:
            assigned = True
            continue
        if tok == "=":
            assigned = True
            continue
        if tok in ("&&", "||"):
            swap("||" if tok == "&&" else "&&", "%s to %s" % (tok, "||" if tok == "&&" else "&&"))
        elif tok in ("==", "!="):
            swap("!=" if tok == "==" else "==", "%s to %s" % (tok, "!=" if tok == "==" else "=="))
        elif tok in ("<", ">", "<=", ">=") and binary and not (is_constant(prev) and is_constant(nxt)):
            opposite = {"<": ">=", ">": "<=", "<=": ">", ">=": "<"}[tok]
            swap(opposite, "%s to %s" % (tok, opposite))
        elif tok in ("+", "-") and binary and not (is_constant(prev) and is_constant(nxt)):
            swap("-" if tok == "+" else "+", "%s to %s" % (tok, "-" if tok == "+" else "+"))
        elif tok in ("&", "|") and binary:
            swap("|" if tok == "&" else "&", "%s to %s" % (tok, "|" if tok == "&" else "&"))
        elif tok == "^" and binary:
            swap("~^", "^ to ~^")
        elif tok in ("1'b0", "1'b1"):
            replication_fill = prev == "{" and is_operand_end(prev2)
            if not replication_fill:
                swap("1'b1" if tok == "1'b0" else "1'b0", "%s to %s" % (tok, "1'b1" if tok == "1'b0" else "1'b0"))
        elif tok in ("~", "!") and not binary and nxt is not None and (nxt == "(" or re.match(r"^[A-Za-z_]", nxt)):
            mutated = list(tokens)
            mutated[index] = ""
            found.append(("drop %s" % tok, "".join(mutated) + tail))
    return found


def candidates(path):
    """Yield (kind, line) for every logic line of a file that a fault applies to"""
    with open(path) as handle:
        lines = handle.read().split("\n")
    in_block_comment = False
    skipping = False
    lhs = ""
    condition_open = 0
    for number, raw in enumerate(lines, start=1):
        text = raw
        if in_block_comment:
            if "*/" not in text:
                continue
            in_block_comment = False
            text = text.split("*/", 1)[1]
        if "/*" in text and "*/" not in text.split("/*", 1)[1]:
            in_block_comment = True
            text = text.split("/*", 1)[0]
        code = strip_comment(text)
        if skipping or DECLARATION.match(code):
            skipping = ";" not in code
            continue
        if not code.strip() or "\t" in raw or "$" in code or "rst_n" in code or SKIP_LINE.match(code):
            continue

        # Work out the statement the line belongs to
        statement = LEADING.sub("", LABEL.sub("", code))
        if CONDITION.match(statement):
            kind = "control"
            condition_open = statement.count("(") - statement.count(")")
        elif condition_open > 0:
            kind = "control"
            condition_open += statement.count("(") - statement.count(")")
        else:
            port = PORT.match(statement)
            target = assigned_name(statement)
            if port:
                lhs = port.group(1)
            elif target:
                lhs = target
            kind = classify(lhs)
            if kind == "data" and not DATA_NAME.search(lhs.lower()) and LOGICAL.search(code.replace("<=", "", 1)):
                kind = "control"
            # A lone one-bit constant sets a flag or a strobe
            if FLAG_SET.search(code):
                kind = "control"
        if faults(raw):
            yield kind, number
        if code.rstrip().endswith(";") and condition_open <= 0:
            lhs = ""


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "candidates":
        for path in sys.argv[2:]:
            for kind, number in candidates(path):
                print("%s\t%s\t%d" % (kind, path, number))
    elif len(sys.argv) == 5 and sys.argv[1] == "fault":
        path, number, key = sys.argv[2], int(sys.argv[3]), sys.argv[4]
        with open(path) as handle:
            raw = handle.read().split("\n")[number - 1]
        options = faults(raw)
        if not options:
            sys.exit("no fault applies to %s:%d" % (path, number))
        name, new = random.Random(key).choice(options)
        print("%s\t%s\t%s" % (name, raw.strip(), new.strip()))
    else:
        sys.exit("usage: mutant_lines.py candidates FILE... | fault FILE LINE KEY")


if __name__ == "__main__":
    main()
