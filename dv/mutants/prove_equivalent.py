#!/usr/bin/env python3
"""Prove a mutant row equivalent to the unmutated RTL with Yosys.

The row's line is replaced in a copy of its file, and both versions of the module are read with
slang from the build's file list and flattened. The equiv method compares them with equiv_make,
equiv_struct, equiv_simple and equiv_induct, and passes only when equiv_status finds no unproven
cell. The sec method, for modules too wide for equiv_simple, builds a miter of the two, both
started from all flip-flops at zero, and passes only when ABC's dprove finds it equivalent by
induction.

The relational method is for a combinational module whose mutant differs at its outputs only in
a value that its parent stores and that no later step reads. A harness module instantiates the
two versions, renamed <top>_gold and <top>_gate, and drives o_equal, which SAT must prove always
1, and o_identical, which SAT must show can be 0, so that the proof is not vacuous.

The cut method cuts out every child instance of the module and every flip-flop of its own, so
that their outputs become free inputs and their inputs outputs, for the module as it is and as
mutated (both as they are when the row's line lies in a child). Without --relate, ABC must prove
the two cuts equal, so that both versions give the same outputs and next states from any state.
With --relate the two cuts see the same inputs but on the named ports, where the second sees the
first one's value with the relation's free bits changed, or any value for the relation free.
ABC must then prove every other output equal and the named outputs related, and must find that
the two copies can differ where an output is related. With a child's own
relational proof this shows, one cycle at a time, that a value which the module only stores and
gives back cannot reach its outputs. Children are taken to keep what they are given, and a RAM
to return the word last written.
"""
import argparse
import json
import os
import re
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_mutants import load  # noqa: E402


def mutate(row, source, target):
    lines = open(source).read().split("\n")
    number = int(row["line"]) - 1
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # the table is aligned by old text when lines move
        if len(hits) != 1:
            raise SystemExit("FAIL: mutant %s: its old text is not on exactly one line of %s"
                             % (row["id"], row["file"]))
        number = hits[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    open(target, "w").write("\n".join(lines))


def file_list(listing, original, replacement, target):
    out = []
    found = False
    for line in open(listing):
        if line.strip() == original:
            line = "".join(name + "\n" for name in replacement.split())
            found = True
        out.append(line)
    if replacement != original and not found:
        raise SystemExit("FAIL: %s is not in %s" % (original, listing))
    open(target, "w").writelines(out)


def read_script(listing, top, name, options):
    return ("read_slang --ignore-assertions %s -f %s --top %s\n"
            "hierarchy -check -top %s\nproc\nflatten\nopt_clean\nrename %s %s\n"
            "design -stash %s\n" % (" ".join(options), listing, top, top, top, name, name))


def cut_script(listing, top, name, options, netlist, ports):
    # children and flip-flops become ports, and nothing that holds state may remain
    return ("read_slang --ignore-assertions --keep-hierarchy %s -f %s --top %s\n"
            "hierarchy -check -top %s\nproc\nopt_clean\ncd %s\n"
            "expose -evert c:* t:$* %%d\nexpose -evert-dff t:$*dff*\nopt_clean\n"
            # a flip-flop that feeds another bit of its own wire, as in a shift register, is cut
            # once that wire is split at its drivers
            "splitnets -driver t:$*dff* %%x:+[Q]\nexpose -evert-dff t:$*dff*\ncd\nopt_clean\n"
            "select -assert-none %s/t:$mem* %s/t:$*dff* %s/t:$*latch* %s/c:* t:$* %%d\n"
            "rename %s %s\nselect %s\n"
            "write_verilog -noattr -selected %s\nwrite_json -selected %s\n"
            % (" ".join(options), listing, top, top, top, top, top, top, top, top, name, name,
               netlist, ports))


def cut_harness(top, ports, relate, package, target, kind):
    """The gold and gate cuts side by side, with o_bad set on a mismatch or on any difference."""
    copies = [json.load(open(p))["modules"]["%s_%s_cut" % (top, n)]["ports"]
              for n, p in zip(("gold", "gate"), ports)]
    names = copies[0]
    if {n: (p["direction"], len(p["bits"])) for n, p in names.items()} != \
            {n: (p["direction"], len(p["bits"])) for n, p in copies[1].items()}:
        raise SystemExit("FAIL: the two cuts of %s have different ports" % top)
    missing = [p for p in relate if p not in names]
    if missing:
        raise SystemExit("FAIL: the cut module has no port %s" % ", ".join(missing))
    decls, wires, gold, gate, equal, same = [], [], [], [], [], []
    for index, (name, port) in enumerate(sorted(names.items())):
        width = len(port["bits"])
        local = "p%d_%s" % (index, re.sub(r"\W", "_", name))
        relation = relate.get(name)
        if port["direction"] == "input":
            decls.append("    input logic [%d:0] %s," % (width - 1, local))
            gold.append("      .\\%s (%s)" % (name, local))
            if relation:
                decls.append("    input logic [%d:0] %s_free," % (width - 1, local))
            if relation == "free":
                gate.append("      .\\%s (%s_free)" % (name, local))
            elif relation:
                gate.append("      .\\%s (%s_vary(%s, %s_free))" % (name, relation, local, local))
            else:
                gate.append("      .\\%s (%s)" % (name, local))
        else:
            wires.append("  logic [%d:0] %s_gold;" % (width - 1, local))
            wires.append("  logic [%d:0] %s_gate;" % (width - 1, local))
            gold.append("      .\\%s (%s_gold)" % (name, local))
            gate.append("      .\\%s (%s_gate)" % (name, local))
            same.append("(%s_gold == %s_gate)" % (local, local))
            if relation and relation != "free":
                equal.append("%s_match(%s_gold, %s_gate)" % (relation, local, local))
            elif not relation:
                equal.append(same[-1])
    terms = equal if kind == "mismatch" else same
    text = ("module %s_cut_%s\n  import cel_pkg::*;\n%s(\n%s\n    output logic o_bad\n);\n\n"
            "%s\n\n  %s_gold_cut u_gold (\n%s\n  );\n\n  %s_gate_cut u_gate (\n%s\n  );\n\n"
            "  assign o_bad = !(%s);\n\nendmodule\n"
            % (top, kind, "  import %s::*;\n" % package if package else "", "\n".join(decls),
               "\n".join(wires), top, ",\n".join(gold), top, ",\n".join(gate),
               " &&\n      ".join(terms or ["1'b1"])))
    open(target, "w").write(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("table")
    parser.add_argument("id")
    parser.add_argument("--top", required=True, help="module that holds the row's line")
    parser.add_argument("--build", choices=["large", "small"], required=True)
    parser.add_argument("--method", choices=["equiv", "sec", "relational", "cut"],
                        default="equiv")
    parser.add_argument("--harness", help="harness module file of the relational method, or the "
                        "package of the cut method's relations")
    parser.add_argument("--relate", nargs="+", default=[], metavar="PORT:RELATION",
                        help="cut method: a port of the cut module and the relation of its two "
                        "copies, whose <relation>_vary and <relation>_match the package gives")
    parser.add_argument("--seq", type=int, default=2, help="equiv_simple -seq depth")
    parser.add_argument("--root", default="build/proofs")
    parser.add_argument("--slang", action="append", default=[],
                        help="slang option for both reads, such as -Wno-error=index-oob")
    args = parser.parse_args()

    rows = [r for r in load(args.table) if r["id"] == args.id]
    if len(rows) != 1:
        print("FAIL: mutant %s is not in %s" % (args.id, args.table))
        return 1
    row = rows[0]
    work = os.path.abspath(os.path.join(args.root, "m%s-%s" % (args.id, args.build)))
    os.makedirs(work, exist_ok=True)

    mutated = os.path.join(work, os.path.basename(row["file"]))
    mutate(row, row["file"], mutated)
    listing = "rtl/cel_%s.f" % args.build
    gold = os.path.join(work, "gold.f")
    gate = os.path.join(work, "gate.f")
    file_list(listing, row["file"], row["file"], gold)
    file_list(listing, row["file"], mutated, gate)

    script = os.path.join(work, "proof.ys")
    aiger = os.path.join(work, "miter.aig")
    differ = False
    relate = {}
    if args.method == "cut":
        for item in args.relate:
            port, _, relation = item.rpartition(":")
            if not port or not relation:
                parser.error("--relate takes PORT:RELATION, not %s" % item)
            relate[port] = relation
        own = re.search(r"^module %s\b" % re.escape(args.top), open(row["file"]).read(), re.M)
        # with the row's line in a child both cuts are unmutated, and only relations can differ
        if not own and not relate:
            parser.error("the row's line is not in %s, so the cut method needs --relate"
                         % args.top)
        if any(r != "free" for r in relate.values()) and not args.harness:
            parser.error("relations other than free need --harness, their package")
        ports = []
        for name, listing_copy in (("gold", gold), ("gate", gate)):
            netlist = os.path.join(work, "%s_%s_cut.v" % (args.top, name))
            ports.append(os.path.join(work, "%s_%s_cut.json" % (args.top, name)))
            cut = os.path.join(work, "cut_%s.ys" % name)
            open(cut, "w").write(cut_script(listing_copy, args.top, "%s_%s_cut" % (args.top, name),
                                            args.slang, netlist, ports[-1]))
            cut_log = os.path.join(work, "cut_%s.log" % name)
            if subprocess.call(["yosys", "-q", "-l", cut_log, "-s", cut],
                               stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT) != 0:
                print("FAIL: mutant %s: %s could not be cut, see %s"
                      % (args.id, args.top, os.path.relpath(cut_log)))
                return 1
        if not relate:
            # two purely combinational netlists: ABC's miter proof sweeps their shared logic
            text = "".join("read_verilog %s\n" % os.path.join(work, "%s_%s_cut.v" % (args.top, n))
                           for n in ("gold", "gate"))
            text += ("miter -equiv -flatten %s_gold_cut %s_gate_cut miter\nhierarchy -top miter\n"
                     "opt -full\ntechmap\nopt -fast\naigmap\nopt_clean\nwrite_aiger %s\n"
                     % (args.top, args.top, aiger))
    if args.method == "cut" and relate:
        package = None
        extra = []
        if args.harness:
            names = re.findall(r"^\s*package\s+(\w+)\s*;", open(args.harness).read(), re.M)
            if len(names) != 1:
                raise SystemExit("FAIL: %s does not declare exactly one package" % args.harness)
            package = names[0]
            extra.append(args.harness)
        directions = json.load(open(ports[0]))["modules"]["%s_gold_cut" % args.top]["ports"]
        differ = any(directions[p]["direction"] == "output" for p in relate)
        # Each check goes to ABC as a miter of its own: o_bad of the mismatch harness must never
        # rise, and where an output is related o_bad of the differ harness must be able to, so
        # that the relations are not vacuous.
        extra += [os.path.join(work, "%s_%s_cut.v" % (args.top, n)) for n in ("gold", "gate")]
        text = ""
        for kind in ("mismatch", "differ") if differ else ("mismatch",):
            harness = "%s_cut_%s" % (args.top, kind)
            harness_file = os.path.join(work, harness + ".sv")
            cut_harness(args.top, ports, relate, package, harness_file, kind)
            both = os.path.join(work, "%s.f" % kind)
            open(both, "w").writelines(open(listing).readlines() +
                                       [name + "\n" for name in extra + [harness_file]])
            text += ("design -reset\nread_slang --ignore-assertions %s -f %s --top %s\n"
                     "hierarchy -check -top %s\nproc\nflatten\nopt -full\ntechmap\nopt -fast\n"
                     "aigmap\nopt_clean\nwrite_aiger -zinit %s\n"
                     % (" ".join(args.slang), both, harness, harness,
                        os.path.join(work, kind + ".aig")))
    elif args.method == "cut":
        pass
    elif args.method == "relational":
        if not args.harness:
            parser.error("the relational method needs --harness")
        copies = []
        for name, source in (("gold", row["file"]), ("gate", mutated)):
            text = open(source).read()
            header = "module %s\n" % args.top
            if text.count(header) != 1:
                raise SystemExit("FAIL: module %s is not declared once in %s" % (args.top, source))
            copies.append(os.path.join(work, "%s_%s.sv" % (args.top, name)))
            open(copies[-1], "w").write(text.replace(header, "module %s_%s\n" % (args.top, name)))
        # a port that the harness leaves open would weaken the proof without failing it
        text = open(row["file"]).read()
        header = text[text.index("module %s\n" % args.top):]
        header = header[:header.index(");")]
        ports = re.findall(r"^\s*(?:input|output)\b.*?(\w+)\s*(?:\[[^\]]*\])?\s*,?\s*$",
                           header, re.M)
        connected = re.findall(r"^\s*\.(\w+)\s*\(", open(args.harness).read(), re.M)
        missing = [p for p in ports if connected.count(p) != 2]
        if not ports or missing:
            raise SystemExit("FAIL: the harness does not connect %s on both copies"
                             % ", ".join(missing or ["any port"]))
        both = os.path.join(work, "both.f")
        file_list(listing, row["file"], " ".join(copies + [args.harness]), both)
        harness = os.path.splitext(os.path.basename(args.harness))[0]
        text = ("read_slang --ignore-assertions %s -f %s --top %s\n"
                "hierarchy -check -top %s\nproc\nflatten\nopt\n"
                "sat -prove o_identical 1 -falsify\n"
                "sat -prove o_equal 1 -verify\n"
                % (" ".join(args.slang), both, harness, harness))
    else:
        text = (read_script(gold, args.top, "gold", args.slang) +
                read_script(gate, args.top, "gate", args.slang) +
                "design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n")
        if args.method == "equiv":
            # the reduced widths let equiv_struct merge the two copies cell by cell
            text += ("opt -full\nwreduce\nopt_clean\n"
                     "equiv_make gold gate equiv\nhierarchy -top equiv\n"
                     "equiv_struct\nequiv_simple -seq %d\nequiv_induct\n"
                     "equiv_status -assert\n" % args.seq)
        else:
            text += ("miter -equiv -flatten gold gate miter\nhierarchy -top miter\n"
                     "setundef -zero -init\nmemory_map\nopt -full\ntechmap\nopt -fast\ndffunmap\n"
                     "aigmap\nopt_clean\nwrite_aiger %s\n" % aiger)
    open(script, "w").write(text)

    start = time.time()
    log = os.path.join(work, "proof.log")
    rc = subprocess.call(["yosys", "-q", "-l", log, "-s", script],
                         stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    abc_proof = args.method == "sec" or (args.method == "cut" and not relate)
    if args.method == "cut" and relate:
        status = []
        # on a network without latches dprove answers as CEC, UNSATISFIABLE when o_bad is 0
        checks = [("mismatch", ("Networks are equivalent", "UNSATISFIABLE"),
                   "mismatch, never:")]
        if differ:
            checks.append(("differ", ("Networks are NOT EQUIVALENT", "SATISFIABLE"),
                           "difference, possible:"))
        for name, wanted, label in checks if rc == 0 else []:
            abc = subprocess.run(["yosys-abc", "-c", "read_aiger %s; strash; dprove"
                                  % os.path.join(work, name + ".aig")],
                                 capture_output=True, text=True)
            open(log, "a").write(abc.stdout + abc.stderr)
            answer = [l.strip() for l in abc.stdout.splitlines() if "quivalent" in l or
                      "QUIVALENT" in l or "UNDECIDED" in l or "SATISFIABLE" in l]
            status.append("%s %s" % (label, answer[-1] if answer else "no answer"))
            if abc.returncode != 0 or not any(l.startswith(w) for l in answer for w in wanted):
                rc = 1
    elif args.method == "relational":
        answers = [l.strip() for l in open(log, errors="replace")
                   if l.startswith("SAT proof finished") or l.startswith("ERROR")]
        labels = ["o_identical, which must fail:", "o_equal, which must hold:"]
        status = ["%s %s" % (label, answer) for label, answer in zip(labels, answers)]
    elif args.method == "equiv":
        status = [l.strip() for l in open(log, errors="replace") if "equiv" in l.lower() and
                  ("proven" in l or "unproven" in l.lower() or "Found" in l)]
    else:
        status = []
        if rc == 0 and abc_proof:
            abc = subprocess.run(["yosys-abc", "-c", "read_aiger %s; print_stats; strash; dprove"
                                  % aiger], capture_output=True, text=True)
            open(log, "a").write(abc.stdout + abc.stderr)
            status = [l.strip() for l in abc.stdout.splitlines() if "quivalent" in l or
                      "failed" in l or "asserted" in l or "UNDECIDED" in l or "SATISFIABLE" in l]
            # dprove answers in its text, not in its exit code
            # a miter without latches is answered as CEC, UNSATISFIABLE when it never rises
            proved = ("Networks are equivalent",) if args.method == "sec" else \
                ("Networks are equivalent", "UNSATISFIABLE")
            if abc.returncode != 0 or not any(l.startswith(proved) for l in status):
                rc = 1
    secs = time.time() - start
    for line in status[-4:]:
        print("  " + line)
    if rc != 0:
        print("FAIL: mutant %s (%s, %s build) not proved, see %s (%.0f s)"
              % (args.id, args.top, args.build, os.path.relpath(log), secs))
        return 1
    if args.method == "relational":
        print("PASS: mutant %s (%s, %s build) agrees with the RTL outside the harness's field "
              "(%.0f s)" % (args.id, args.top, args.build, secs))
    elif args.method == "cut" and differ:
        print("PASS: mutant %s (%s, %s build): cut at its children and flip-flops, the module "
              "keeps the relation of the named ports and is equal elsewhere (%.0f s)"
              % (args.id, args.top, args.build, secs))
    elif args.method == "cut":
        print("PASS: mutant %s (%s, %s build): cut at its children and flip-flops, both versions "
              "give equal outputs and next states%s (%.0f s)"
              % (args.id, args.top, args.build, ", whatever the free ports carry" if relate else "",
                 secs))
    else:
        print("PASS: mutant %s (%s, %s build) is equivalent by %s (%.0f s)"
              % (args.id, args.top, args.build, args.method, secs))
    return 0


if __name__ == "__main__":
    sys.exit(main())
