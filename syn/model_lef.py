#!/usr/bin/env python3
"""Write a LEF abstract for a Liberty timing model, so that OpenROAD can link an instance of it.

The outline is a square of the model's area and the pins are placed in rows inside it. Only the
pin names and directions matter to the timing run.
"""
import math
import re
import sys


def main():
    library, = sys.argv[1:]
    with open(library) as stream:
        text = stream.read()

    cell = re.search(r'^\s*cell \("(\w+)"\) \{\s*\n\s*area : ([0-9.]+)', text, re.M)
    if not cell:
        sys.exit("%s: no cell with an area" % library)
    name, area = cell.group(1), float(cell.group(2))
    pins = re.findall(r'^\s*pin\("([^"]+)"\) \{\s*\n\s*direction : (input|output|inout);', text,
                      re.M)
    if not pins:
        sys.exit("%s: no pin" % library)

    side = max(math.sqrt(area), 10.0)
    per_row = int(side / 0.2)
    print("VERSION 5.8 ;\nBUSBITCHARS \"[]\" ;\nDIVIDERCHAR \"/\" ;\n")
    print("MACRO %s\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE %.3f BY %.3f ;" % (name, side, side))
    for index, (pin, direction) in enumerate(pins):
        x = 0.2 * (index % per_row)
        y = 0.2 * (index // per_row)
        print("  PIN %s\n    DIRECTION %s ;\n    USE %s ;" % (pin, direction.upper(),
              "CLOCK" if pin == "i_clk" else "SIGNAL"))
        print("    PORT\n      LAYER M4 ;\n        RECT %.3f %.3f %.3f %.3f ;\n    END\n  END %s"
              % (x, y, x + 0.05, y + 0.05, pin))
    print("END %s\n\nEND LIBRARY" % name)


if __name__ == "__main__":
    main()
