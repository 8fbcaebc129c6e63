#!/usr/bin/env python3
"""Apply the first operator of the fixed list that changes the given line."""
import re
import sys

# Order is fixed; the first operator that matches outside a comment is used.
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-\[])-(?![-:>])", "+"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
    ("drop-not", r"~", ""),
]


def main():
    line = sys.argv[1]
    code, _, comment = line.partition("//")
    # Skip the target of a non-blocking assignment so "<=" is never read as a compare.
    head, sep, tail = code.partition("<=") if re.match(r"^\s*[\w\[\]\.:]+\s*<=", code) else ("", "", code)
    for name, pattern, replacement in OPERATORS:
        new_tail, count = re.subn(pattern, replacement, tail, count=1)
        if count:
            new = head + sep + new_tail + (("//" + comment) if comment else "")
            print(f"{name}\t{new.strip()}")
            return 0
    return 1


if __name__ == "__main__":
    sys.exit(main())
