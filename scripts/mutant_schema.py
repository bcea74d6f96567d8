#!/usr/bin/env python3
"""Writes the mutant table's rows for the given units into a copy of the tree as one mutant schema."""
import argparse
import collections
import os
import sys

SELECTOR = "mutant_id"

DECLARATION = [
    "",
    "  // MUTANT SELECTOR",
    f"  integer {SELECTOR};",
    "  initial begin",
    f'    if (!$value$plusargs("mutant=%d", {SELECTOR})) begin',
    f"      {SELECTOR} = 0;",
    "    end",
    "  end",
]


def read_table(path):
    rows = []
    with open(path) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#") or text.startswith("id\t"):
                continue
            fields = text.split("\t")
            if len(fields) != 8:
                sys.exit(f"{path}: unparsed row: {text}")
            keys = ("id", "unit", "file", "line", "kind", "old", "new", "test")
            rows.append(dict(zip(keys, fields)))
    return rows


def groups(text):
    """Matching parenthesis pairs of text, innermost first."""
    stack = []
    pairs = []
    for index, char in enumerate(text):
        if char == "(":
            stack.append(index)
        elif char == ")":
            if not stack:
                return None
            pairs.append((stack.pop(), index))
    if stack:
        return None
    return sorted(pairs, key=lambda pair: pair[1] - pair[0])


def top_level_comma(text):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == "," and depth == 0:
            return True
    return False


def choose(old, new, number):
    """Line text with the change behind the selector, or None when no form fits."""
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    old_end = len(old) - suffix
    shift = len(new) - len(old)

    def switch(new_part, old_part):
        return f"(({SELECTOR} == {number}) ? ({new_part}) : ({old_part}))"

    # Smallest parenthesized group around the change
    old_pairs = groups(old)
    new_pairs = groups(new)
    if old_pairs is not None and new_pairs is not None:
        for start, stop in old_pairs:
            if not (start < prefix and stop >= old_end):
                continue
            if (start, stop + shift) not in new_pairs:
                continue
            old_inner = old[start + 1:stop]
            new_inner = new[start + 1:stop + shift]
            if top_level_comma(old_inner) or top_level_comma(new_inner):
                continue
            return old[:start] + switch(new_inner, old_inner) + old[stop + 1:]

    # Right-hand side of an assignment
    if not (old.endswith(";") and new.endswith(";")):
        return None
    depth = 0
    operator = None
    for index, char in enumerate(old):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and old.startswith("<=", index):
            operator = index + 2
            break
        elif depth == 0 and char == "=" and old[index - 1] not in "!<>=" and old[index + 1] != "=":
            operator = index + 1
            break
    if operator is None or prefix < operator:
        return None
    old_value = old[operator:-1].strip()
    new_value = new[operator:-1].strip()
    return old[:operator] + " " + switch(new_value, old_value) + ";"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--copy", required=True, help="root of the copy of the tree to rewrite")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = [row for row in read_table(args.table) if row["unit"] in args.units]
    by_file = collections.defaultdict(list)
    status = {}
    for row in rows:
        path = os.path.join(args.copy, row["file"])
        with open(path) as handle:
            lines = handle.read().split("\n")
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].lstrip(" ") != row["old"]:
            status[row["id"]] = "NOLINE"
            print(f"MUTANT {row['id']}: {row['file']}:{row['line']} no longer holds the table's text", file=sys.stderr)
            continue
        by_file[row["file"]].append(row)

    for name, file_rows in by_file.items():
        path = os.path.join(args.copy, name)
        with open(path) as handle:
            lines = handle.read().split("\n")
        taken = set()
        for row in file_rows:
            number = int(row["line"])
            if number in taken:
                sys.exit(f"MUTANT {row['id']}: a second row on {name}:{number}, which one schema can't hold")
            taken.add(number)
            text = lines[number - 1]
            indent = text[:len(text) - len(text.lstrip(" "))]
            rewritten = choose(row["old"], row["new"], int(row["id"].lstrip("M")))
            if rewritten is None:
                sys.exit(f"MUTANT {row['id']}: no selector form fits {name}:{number}")
            lines[number - 1] = indent + rewritten
            status[row["id"]] = "OK"

        # Selector after the port list, so every mutated line sees it
        header = next((index for index, text in enumerate(lines) if text.startswith("module ")), None)
        close = next((index for index in range(header or 0, len(lines)) if lines[index] == ");"), None)
        if header is None or close is None:
            sys.exit(f"{name}: no module header to place the selector after")
        lines[close + 1:close + 1] = DECLARATION
        with open(path, "w") as handle:
            handle.write("\n".join(lines))

    for row in rows:
        print(f"{row['id']}\t{int(row['id'].lstrip('M'))}\t{row['test']}\t{status[row['id']]}")


if __name__ == "__main__":
    main()
