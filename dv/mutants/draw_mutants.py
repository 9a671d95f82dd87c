#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn with shuf from a fixed random source, per unit, half from control logic. Each
drawn line takes the first operator of OPERATORS that applies. Rows already in the table stay;
a new draw only adds rows, for the units named on the command line. A unit can be narrowed to
the lines that match a pattern, so that a draw lands on one part of a large file.

With --ci the table is left alone, and COUNT of its rows are picked for the CI run instead: the
rows of each unit (RTL folder) are shuffled with shuf from a random source fixed per unit and
kind, and the units then give one row in turn, half the rows from control lines and half from
data lines. Rows that make mutants would not run (pending, or on a listed known failure) are not
picked.
"""
import argparse
import os
import re
import subprocess
import sys

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"(?<![&])&(?![&])", "|"),
    (r"\^", "|"),
]
CONTROL = re.compile(r"valid|ready|state|_st\b|ST_|busy|full|empty|count|credit|done|drop|"
                     r"abort|enable|head|tail|phase|last|first|if \(|case")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"assert|assume|cover|a_\w+:|\$|`)|property|@\(|\bbegin\b\s*$")
# assertions, lint sinks and elaboration-time parameter checks are not logic
ASSERTION = re.compile(r"assert property|assume property|cover property|^\s*a_\w+\s*:\s*$")
NOT_LOGIC = re.compile(r"unused|\$error|\$fatal|g_bad|\|->|\|=>|\$stable|\$past")
# A generate loop's bound only sets how many copies elaborate, and one copy more indexes past its
# arrays, which the tools reject or prove unreachable, so those headers are not drawn.
GENERATE_LOOP = re.compile(r"\bfor\s*\(\s*genvar\b")
FIELDS = ["id", "file", "line", "old", "new", "test", "kind"]


def candidates(files, lines=None):
    out = []
    for path in files:
        in_assertion = False
        text_lines = open(path).read().split("\n")
        # rows are matched again by their old text when lines move, so that text must be unique
        seen = {}
        for text in text_lines:
            seen[text.strip()] = seen.get(text.strip(), 0) + 1
        for number, text in enumerate(text_lines, 1):
            body = text.rstrip("\n")
            if ASSERTION.search(body):
                in_assertion = True
            if in_assertion:
                in_assertion = ";" not in body.split("//")[0]
                continue
            if SKIP.search(body) or NOT_LOGIC.search(body) or GENERATE_LOOP.search(body) \
                    or not body.strip():
                continue
            if seen[body.strip()] > 1 or (lines and not lines.search(body)):
                continue
            for pattern, new in OPERATORS:
                code = body.split("//")[0]
                match = re.search(pattern, code)
                if match:
                    mutated = code[:match.start()] + new + code[match.end():]
                    kind = "control" if CONTROL.search(code) else "data"
                    out.append((path, number, body, mutated + body[len(code):], kind))
                    break
    return out


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    cmd = ["bash", "-c", "shuf -n %d --random-source=<(yes %s)" % (count, seed)]
    picked = subprocess.run(cmd, input=text, capture_output=True, text=True, check=True)
    return [items[int(i)] for i in picked.stdout.split()]


def read_ids(path):
    """Ids named by a pending list, each an id or a range such as 94-95."""
    ids = set()
    if path and os.path.exists(path):
        for line in open(path):
            if line.strip() and not line.startswith("#"):
                first, _, last = line.split()[0].partition("-")
                ids.update(str(i) for i in range(int(first), int(last or first) + 1))
    return ids


def read_known(path):
    if not path or not os.path.exists(path):
        return set()
    return {l.split()[0] for l in open(path) if l.strip() and not l.startswith("#")}


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def pick_ci(rows, count, left_out):
    """Return COUNT rows spread over the units, half of them on control lines."""
    units = {}
    for row in rows:
        if row[0] not in left_out:
            units.setdefault(unit_of(row[1]), {"control": [], "data": []})[row[6]].append(row)
    order = shuf(sorted(units), len(units), "ci-units")
    picked = []
    turn = 0
    for kind, share in (("control", (count + 1) // 2), ("data", count // 2)):
        queues = {u: shuf(units[u][kind], len(units[u][kind]), "ci-%s-%s" % (kind, u))
                  for u in order}
        share = min(share, count - len(picked))
        # the data rows go on from the unit where the control rows stopped
        while share > 0 and any(queues.values()):
            unit = order[turn % len(order)]
            turn += 1
            if queues[unit]:
                picked.append(queues[unit].pop(0))
                share -= 1
    return sorted(picked, key=lambda row: int(row[0]))


def write_ci(path, picked, command, excluded):
    with open(path, "w") as out:
        out.write("# generated by %s\n" % command)
        out.write("# mutant rows of make mutants, picked across the units, half on control lines; "
                  "make mutants-all runs the whole table\n")
        out.write("# not picked: %s\n" % excluded)
        out.write("# id\tfile\ttest\tkind\n")
        for row in picked:
            out.write("\t".join([row[0], row[1], row[5], row[6]]) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--ci", type=int, metavar="COUNT",
                        help="pick COUNT rows of the table for CI instead of drawing new rows")
    parser.add_argument("--out", help="list file of the picked rows")
    parser.add_argument("--pending", help="rows that make mutants leaves out")
    parser.add_argument("--known", help="known failures, whose rows make mutants leaves out")
    parser.add_argument("--unit", nargs="+", action="append", default=[],
                        metavar="GLOB_DIR TEST COUNT [PATTERN]",
                        help="RTL folder or file prefix, the test that must catch, rows to add, "
                        "and a pattern that the drawn lines must match")
    args = parser.parse_args()
    for unit in args.unit:
        if len(unit) not in (3, 4):
            parser.error("--unit takes a prefix, a test, a count and an optional pattern")
    rows = []
    if os.path.exists(args.table):
        rows = [l.rstrip("\n").split("\t") for l in open(args.table)
                if l.strip() and not l.startswith("#")]
    if args.ci:
        if not args.out or args.unit:
            parser.error("--ci takes --out and no --unit")
        known = read_known(args.known)
        # rows on the top-level bench would need the bench built in the mutant copy
        left_out = read_ids(args.pending) | {r[0] for r in rows if r[5] in known or
                                             r[5].startswith("tb-")}
        picked = pick_ci(rows, args.ci, left_out)
        if len(picked) < args.ci:
            print("FAIL: only %d rows can be picked" % len(picked))
            return 1
        command = "python3 dv/mutants/draw_mutants.py " + " ".join(
            a for a in sys.argv[1:])
        excluded = ("rows in %s, rows whose test is in %s, and rows whose test is a top-level "
                    "bench test (tb-*), which make test builds but a mutant copy would build "
                    "again" % (args.pending, args.known))
        write_ci(args.out, picked, command, excluded)
        return 0
    taken = {(r[1], r[2]) for r in rows}
    # a line that has moved since its row was drawn is known by its text
    taken_text = {(r[1], r[3]) for r in rows}
    # ids stay unique when a row has left the table
    next_id = max((int(r[0]) for r in rows), default=0) + 1
    for unit in args.unit:
        prefix, test, count = unit[:3]
        lines = re.compile(unit[3]) if len(unit) == 4 else None
        files = sorted(os.path.join(d, f) for d, _, fs in os.walk("rtl") for f in fs
                       if f.endswith(".sv") and os.path.join(d, f).startswith(prefix))
        pool = [c for c in candidates(files, lines)
                if (c[0], str(c[1])) not in taken and (c[0], c[2].strip()) not in taken_text]
        count = int(count)
        control = [c for c in pool if c[4] == "control"]
        data = [c for c in pool if c[4] == "data"]
        # a kind with too few lines leaves its share to the other
        half = max((count + 1) // 2, count - len(data))
        picked = shuf(control, half, "control-" + prefix)
        picked += shuf(data, count - len(picked), "data-" + prefix)
        for path, number, old, new, kind in picked:
            rows.append([str(next_id), path, str(number), old.strip(), new.strip(), test, kind])
            # a later unit of the same draw may cover this file again
            taken.add((path, str(number)))
            taken_text.add((path, old.strip()))
            next_id += 1
    with open(args.table, "w") as out:
        out.write("# deliberate test bugs: each row is applied to a copy of the tree, never to the"
                  " product\n# " + "\t".join(FIELDS) + "\n")
        for row in rows:
            out.write("\t".join(row) + "\n")


if __name__ == "__main__":
    sys.exit(main())
