#!/usr/bin/env python3
"""Copy the 1R1W RAM model with a fault hook for the tier-2 bench.

python3 dv/unit/t2/t2_fault_ram.py rtl/lib/cel_sram_1r1w.sv OUT

The copy flips stored bits of every word of the RAMs whose depth tb_t2_fault_pkg names, until
each word is written again. The product file is never changed.
"""
import pathlib
import sys

DECLARE = "    logic [ WIDTH-1:0] rdata_r;\n"
ACCESS = "    // a read of the address being written returns the old word\n"
READ = "        rdata_r <= mem_r[raddr];\n"
HOOK_DECLARE = """    logic [DEPTH-1:0] fault_r = '0;
    logic [WIDTH-1:0] fault_mask;
    int unsigned fault_seen = 0;
"""
HOOK = """    assign fault_mask = WIDTH'(tb_t2_fault_pkg::double_bit ? 3 : 1);

    always @(posedge i_clk) begin
      if (tb_t2_fault_pkg::request != fault_seen) begin
        fault_seen = tb_t2_fault_pkg::request;
        if (DEPTH == tb_t2_fault_pkg::depth &&
            (tb_t2_fault_pkg::width == 0 || WIDTH == tb_t2_fault_pkg::width)) begin
          fault_r <= '1;
          tb_t2_fault_pkg::placed += DEPTH;
        end
      end else if (we) begin
        fault_r[waddr] <= 1'b0;
      end
      if (re && fault_r[raddr]) tb_t2_fault_pkg::read_faulty++;
    end

"""


def main():
    source, target = sys.argv[1:3]
    text = pathlib.Path(source).read_text()
    if text.count(DECLARE) != 1 or text.count(ACCESS) != 1 or text.count(READ) != 1:
        sys.exit(f"FAIL: t2 fault RAM: {source} no longer has the lines the hook is placed at")
    text = text.replace(DECLARE, DECLARE + HOOK_DECLARE)
    text = text.replace(ACCESS, HOOK + ACCESS)
    text = text.replace(READ, "        rdata_r <= mem_r[raddr] ^ (fault_r[raddr] ? fault_mask : '0);\n")
    pathlib.Path(target).write_text(text)


if __name__ == "__main__":
    main()
