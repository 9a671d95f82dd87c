#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn with shuf from a fixed random source, per unit, half from control logic. Each
drawn line takes the first operator of OPERATORS that applies. Rows already in the table stay;
a new draw only adds rows, for the units named on the command line.
"""
import argparse
import os
import re
import subprocess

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
FIELDS = ["id", "file", "line", "old", "new", "test", "kind"]


def candidates(files):
    out = []
    for path in files:
        in_assertion = False
        for number, text in enumerate(open(path), 1):
            body = text.rstrip("\n")
            if ASSERTION.search(body):
                in_assertion = True
            if in_assertion:
                in_assertion = ";" not in body.split("//")[0]
                continue
            if SKIP.search(body) or NOT_LOGIC.search(body) or not body.strip():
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("--unit", nargs=3, action="append", default=[],
                        metavar=("GLOB_DIR", "TEST", "COUNT"),
                        help="RTL folder or file prefix, the test that must catch, rows to add")
    args = parser.parse_args()
    rows = []
    if os.path.exists(args.table):
        rows = [l.rstrip("\n").split("\t") for l in open(args.table)
                if l.strip() and not l.startswith("#")]
    taken = {(r[1], r[2]) for r in rows}
    # ids of removed rows are never given again
    next_id = max((int(r[0]) for r in rows), default=0) + 1
    for prefix, test, count in args.unit:
        files = sorted(os.path.join(d, f) for d, _, fs in os.walk("rtl") for f in fs
                       if f.endswith(".sv") and os.path.join(d, f).startswith(prefix))
        pool = [c for c in candidates(files) if (c[0], str(c[1])) not in taken]
        count = int(count)
        control = [c for c in pool if c[4] == "control"]
        data = [c for c in pool if c[4] == "data"]
        half = (count + 1) // 2
        picked = shuf(control, half, "control-" + prefix) + \
            shuf(data, count - half, "data-" + prefix)
        for path, number, old, new, kind in picked:
            rows.append([str(next_id), path, str(number), old.strip(), new.strip(), test, kind])
            next_id += 1
    with open(args.table, "w") as out:
        out.write("# deliberate test bugs: each row is applied to a copy of the tree, never to the"
                  " product\n# " + "\t".join(FIELDS) + "\n")
        for row in rows:
            out.write("\t".join(row) + "\n")


if __name__ == "__main__":
    main()
