#!/usr/bin/env python3
# ============================================================================
# gate_reset.py : netlist reset check from X in Icarus
# ============================================================================

import glob
import os
import re
import subprocess
import sys

PERIOD_NS     = 2.604
RESET_CYCLES  = 8
SETTLE_CYCLES = 8
RAM_MACROS    = ("fakeram7_256x256", "fakeregfile_128x64")
DATA_FIELDS   = {"data", "addr", "sof", "cells", "flow"}
RESET         = re.compile(r"(^|_)(rst|reset)")

# Struct ports with their own valid bit, as (port, element bits, valid bit)
STRUCT_VALID = [
    (r"axis_(out_)?req_o", 589, 588),
    (r"apb_rsp_o",          34,  33),
    (r"(req|gnt)_o",        13,   0),
    (r"grant_o",             7,   6),
]


# A data bit maps to the port and bit of its valid, a control bit to None
def qualifier(name, width, outputs):
    for pattern, element, valid_bit in STRUCT_VALID:
        if re.fullmatch(pattern, name) and width % element == 0:
            return lambda bit: None if bit % element == valid_bit \
                else (name, bit - bit % element + valid_bit)
    words = name[:-2].split("_")
    for cut in range(len(words), 0, -1):
        valid = "_".join(words[:cut]) + "_valid_o"
        field = words[cut:]
        if valid != name and valid in outputs and len(field) <= 1 \
                and set(field) <= DATA_FIELDS and width % outputs[valid] == 0:
            return lambda bit: (valid, bit // (width // outputs[valid]))
    return lambda bit: None


def testbench(top, ports, outputs):
    lines = ["`timescale 1ns/1ps", "module gate_reset_tb;", "  reg clk_i = 1'b0;",
             "  reg rst_n = 1'b0;", "  always #%g clk_i = ~clk_i;" % (PERIOD_NS / 2)]
    lines += ["  wire [%d:0] %s;" % (width - 1, name) for name, width in outputs.items()]
    connections = []
    for name, (direction, width) in ports.items():
        value = "%d'b0" % width
        if direction == "output" or name == "clk_i":
            value = name
        elif RESET.search(name):
            value = "{%d{%s}}" % (width, "rst_n" if re.search(r"n(_?i)?$", name) else "~rst_n")
        connections.append("    .%s(%s)" % (name, value))
    lines += ["  %s dut (" % top, ",\n".join(connections), "  );", "", "  initial begin",
              "    repeat (%d) @(posedge clk_i);" % RESET_CYCLES,
              "    @(negedge clk_i) rst_n = 1'b1;",
              "    repeat (%d) @(posedge clk_i);" % SETTLE_CYCLES, "    @(negedge clk_i);"]
    lines += ['    $display("gate_out %s %%b", %s);' % (name, name) for name in outputs]
    return "\n".join(lines + ["    $finish;", "  end", "endmodule", ""])


def run_logged(command, log):
    result = subprocess.run(command, capture_output=True, text=True)
    with open(log, "w") as handle:
        handle.write(result.stdout + result.stderr)
    return result


def main():
    if len(sys.argv) != 4 or "FLOW_HOME" not in os.environ:
        sys.exit("usage: FLOW_HOME=<flow> gate_reset.py <netlist.v> <top> <work dir>")
    netlist, top, work = sys.argv[1:]
    os.makedirs(work, exist_ok=True)

    # Top ports
    text = open(netlist).read()
    body = re.search(r"^module\s+%s\b(.*?)^endmodule" % re.escape(top), text, re.M | re.S)
    declarations = re.findall(r"^\s*(input|output)\s*(?:\[(\d+):(\d+)\])?\s*([^;]+);",
                              body.group(1) if body else "", re.M)
    ports = {name.strip(): (direction, abs(int(msb or 0) - int(lsb or 0)) + 1)
             for direction, msb, lsb, names in declarations for name in names.split(",")}
    outputs = {name: width for name, (direction, width) in ports.items() if direction == "output"}
    if "clk_i" not in ports or not any(map(RESET.search, ports)) or not outputs:
        sys.exit("gate reset: FAIL no module %s with clk_i, a reset and outputs" % top)

    # Testbench and models. dff.v is left out because it declares the DFFHQN
    # cells of the SEQ file again. The UDP flops of the SEQ file start at X.
    bench = os.path.join(work, "gate_reset_tb.v")
    with open(bench, "w") as handle:
        handle.write(testbench(top, ports, outputs))
    platform = os.path.join(os.environ["FLOW_HOME"], "platforms", "asap7", "verilog")
    models = sorted(glob.glob(os.path.join(platform, "stdcell", "*_RVT_*.v")))
    models.append(os.path.join(platform, "stdcell", "empty.v"))
    models += [os.path.join(platform, macro + ".v") for macro in RAM_MACROS
               if re.search(r"\b%s\b" % macro, text)]

    # Timing checks are off, so Icarus copies each cell's pins to its
    # delayed_* nets
    image = os.path.join(work, "gate_reset.vvp")
    build = run_logged(["iverilog", "-g2012", "-gno-specify", "-s", "gate_reset_tb", "-o", image,
                        bench, netlist] + models, os.path.join(work, "gate_reset.build.log"))
    if build.returncode != 0:
        sys.exit("gate reset: FAIL %s did not compile, see gate_reset.build.log" % top)
    run = run_logged(["vvp", "-n", image], os.path.join(work, "gate_reset.log"))
    values = dict(line.split()[1:3] for line in run.stdout.splitlines()
                  if line.startswith("gate_out "))
    if run.returncode != 0 or set(values) != set(outputs):
        sys.exit("gate reset: FAIL simulation of %s ended early" % top)

    # Unknown bits, data only under a low valid
    unknown_control, unknown_data = [], 0
    for name, width in outputs.items():
        qualify = qualifier(name, width, outputs)
        for bit in (bit for bit in range(width) if values[name][-1 - bit] in "xz"):
            valid = qualify(bit)
            if valid is not None and values[valid[0]][-1 - valid[1]] == "0":
                unknown_data += 1
            else:
                unknown_control.append(name if width == 1 else "%s[%d]" % (name, bit))

    print("control outputs unknown: %d %s" % (len(unknown_control), " ".join(unknown_control[:20])))
    print("data outputs unknown under a low valid: %d" % unknown_data)
    if unknown_control:
        print("gate reset: FAIL %d control outputs unknown" % len(unknown_control))
        return 1
    print("gate reset: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
