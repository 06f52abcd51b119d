"""Applies one operator of the fixed mutant list to a line of RTL."""
import re
import sys

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=[^<>=!]) \+ ", " - "),
    (r"(?<=[^<>=!]) - ", " + "),
    (r"(?<=[^<>=!]) < ", " <= "),
    (r"(?<=[^<>=!]) > ", " >= "),
    (r" >= ", " > "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"~(?=[a-z(])", ""),
    (r"!(?=[a-z(])", ""),
]

text, line = sys.argv[1], int(sys.argv[2])
code = text.split("//")[0]
usable = [op for op in OPERATORS if re.search(op[0], code)]
if not usable:
    sys.exit(1)
# The operator is picked by line number so a redraw gives the same fault.
pattern, replacement = usable[line % len(usable)]
print(re.sub(pattern, replacement, code, count=1) + text[len(code):])
