#!/usr/bin/env python3
"""Mutant helper: list candidate lines, or make one fault on a line."""
import re
import sys

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("minus-to-plus", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("negate-if", r"if \((.*)\)(\s*begin)?\s*$", None),
    ("gt-to-ge", r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    ("lt-to-gt", r"(?<=[\w)\]]) < (?=[\w(])", " > "),
]

SKIP = re.compile(r"^\s*(//|input|output|inout|wire|reg|localparam|parameter|module|`|integer|genvar|\.|end|begin|for \()")
# A wire declared with its logic, admitted only when a draw asks for it
WIRE_LOGIC = re.compile(r"^\s*wire\b[^=;]*=")
CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|done|fire|grant|full|empty|count)\b|_valid|_ready|state_")


def mutate(text):
    """Return (operator, new text) for the first operator that applies, or None."""
    for name, pattern, replacement in OPERATORS:
        if name == "negate-if":
            match = re.search(pattern, text)
            if match:
                tail = match.group(2) or ""
                return name, text[: match.start()] + "if (!(" + match.group(1) + "))" + tail
            continue
        new, count = re.subn(pattern, replacement, text, count=1)
        if count:
            return name, new
    return None


def candidates(paths, wires=False):
    """Print file, line, kind for each line a fault can be made on."""
    for path in paths:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if not text.strip():
                    continue
                if SKIP.match(text) and not (wires and WIRE_LOGIC.match(text)):
                    continue
                if mutate(text) is None:
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                print(f"{path}:{number}:{kind}")


def main():
    if sys.argv[1] == "candidates":
        wires = len(sys.argv) > 2 and sys.argv[2] == "--wires"
        candidates(sys.argv[3:] if wires else sys.argv[2:], wires)
    elif sys.argv[1] == "make":
        path, number = sys.argv[2], int(sys.argv[3])
        with open(path) as handle:
            text = handle.read().split("\n")[number - 1]
        result = mutate(text)
        if result is None:
            sys.exit(1)
        print(f"{result[0]}\t{text.strip()}\t{result[1].strip()}")


if __name__ == "__main__":
    main()
