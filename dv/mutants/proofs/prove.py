#!/usr/bin/env python3
"""Equivalence of a planted fault against the original unit: an unbounded sby
proof of a miter for Olivares-LPM rows, an eqy run for Olivares-RPL and
Olivares-MTL rows."""

import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
import run as mutants  # noqa: E402

PORT = re.compile(r"^\s*(input|output)\s+(?:wire|reg)?\s*(\[[^\]]*\])?\s*(\w+)\s*,?\s*$")


def ports(text, module):
    header = text[text.index("module " + module) :]
    header = header[: header.index(");") + 2]
    found = []
    for line in header.split("\n"):
        match = PORT.match(line.split("//")[0])
        if match:
            found.append((match.group(1), (match.group(2) or "").replace(" ", ""), match.group(3)))
    return found


# An output that its readers take only under a qualifier is compared only then.
# Lanes in electrical idle carry no data, so data and ctrl are masked by them.
QUALIFIED = {
    "m17": {"rx_msg": "gold_rx_msg_valid"},
    "m22": {
        "phy_tx_data": "((gold_phy_tx_data ^ gate_phy_tx_data) & driven_data) == 0",
        "phy_tx_ctrl": "((gold_phy_tx_ctrl ^ gate_phy_tx_ctrl) & ~gold_phy_tx_eidle) == 0",
    },
    "m30": {"dsk_fit": "gold_dsk_done"},
    "m98": {"rx_msg": "gold_rx_msg_valid"},
    "m95": {"m_rx_data": "gold_m_rx_valid"},
    "m96": {"m_rx_data": "gold_m_rx_valid", "slot_busy": "rx_vc < NUM_VC"},
}
# Inputs that come from a register reset elsewhere in the port, held as that
# register holds them, or that follow a rule of the unit that drives them.
ASSUMED = {
    "m22": "assume (!after_reset || tx_lane_on == {`OLV_NUM_LANES{1'b0}});",
    "m96": "assume (!rx_write || rx_vc < NUM_VC);",
    "m98": "assume (!after_reset || !flit_partial);",
}
DRIVEN = """
  wire [`OLV_NUM_LANES*LANE_W-1:0] driven_data;
  genvar lane;
  generate
    for (lane = 0; lane < `OLV_NUM_LANES; lane = lane + 1) begin : g_driven
      assign driven_data[lane*LANE_W+:LANE_W] = {LANE_W{~gold_phy_tx_eidle[lane]}};
    end
  endgenerate
"""


def miter(module, params, found, qualified, assumed):
    block = "rpl" if module.startswith("olv_rpl") else "lpm"
    header = "module miter ("
    if params:
        header = "module miter #(parameter %s) (" % ("NUM_VC = 2" if block == "rpl" else "LANE_W = 40")
    lines = ["`include \"olv_%s_defs.vh\"" % block, "", header]
    inputs = [(width, name) for kind, width, name in found if kind == "input"]
    lines.append(",\n".join("    input wire %s %s" % (width, name) for width, name in inputs))
    lines += [");", ""]
    outputs = [(width, name) for kind, width, name in found if kind == "output"]
    for width, name in outputs:
        lines.append("  wire %s gold_%s, gate_%s;" % (width, name, name))
    binding = ",\n".join(["      .%s(%s)" % (name, name) for _, name in inputs])
    for side, unit in (("gold", module), ("gate", module + "_mutant")):
        wires = ",\n".join(["      .%s(%s_%s)" % (name, side, name) for _, name in outputs])
        lines += ["", "  %s %s %s (" % (unit, params, side), binding + ",", wires, "  );"]
    if any("driven_data" in text for text in qualified.values()):
        lines.append(DRIVEN)
    lines += [
        "",
        "  // reset held in the first cycle",
        "  reg started = 1'b0;",
        "  always @(posedge clk) started <= 1'b1;",
        "  always @(*) if (!started) assume (!rst_n);",
    ]
    if assumed:
        lines += [
            "",
            "  reg after_reset = 1'b0;",
            "  always @(posedge clk) after_reset <= !rst_n;",
            "  always @(*) %s" % assumed,
        ]
    lines += [
        "",
        "  always @(*) begin",
        "    if (started) begin",
    ]
    for _, name in outputs:
        check = "assert (gold_%s == gate_%s);" % (name, name)
        if name in qualified and "==" in qualified[name]:
            check = "assert (%s);" % qualified[name]
        elif name in qualified:
            check = "if (%s) %s" % (qualified[name], check)
        lines.append("      " + check)
    lines += ["    end", "  end", "", "endmodule", ""]
    return "\n".join(lines)


# Olivares-RPL rows whose fault changes only a reset value that no output
# shows take the unbounded miter too, because eqy matches the register on
# both sides and sees its reset differ. So do rows that need an assumption
# on their inputs, which eqy can't take, and the receive buffer's rows,
# because the eqy job does not read its write decoder.
RPL_MITER = {"m63", "m95", "m96"}

# Gold and gate units read with the RAM wrappers and clock gates as black
# boxes, so the proof covers the unit's logic and the inputs of those cells.
# The clock gates hold a latch, which eqy would otherwise have to match.
LIBRARY = {
    "rpl": ("olv_rpl_ram_1p.v", "olv_rpl_ram_1r1w.v", "olv_rpl_clock_gate.v", "olv_rpl_crc.v", "olv_rpl_write_decode.v"),
    "mtl": ("olv_mtl_clock_gate.v",),
}

EQY_JOB = """[gold]
read_verilog -I{rtl} {gold}
read_verilog -lib {library}
prep -top {module}

[gate]
read_verilog -I{rtl} {gate}
read_verilog -lib {library}
prep -top {module}

[strategy simple]
use sat
depth 2
"""


def prove_eqy(row, work, original, planted_path, module, jobs):
    rtl = os.path.join(ROOT, "rtl")
    library = " ".join(os.path.join(rtl, name) for name in LIBRARY[module.split("_")[1]])
    job = os.path.join(work, row["id"] + ".eqy")
    with open(job, "w") as handle:
        handle.write(EQY_JOB.format(rtl=rtl, library=library, gold=os.path.abspath(original),
                                    gate=os.path.abspath(planted_path), module=module))
    result = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", os.path.join(work, "eqy"), job],
                            cwd=work, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    return result.returncode


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("row")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "mut", "proofs"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="partitions proved at once by eqy")
    args = parser.parse_args()
    args.out = os.path.abspath(args.out)

    row = [entry for entry in mutants.read_table() if entry["id"] == args.row][0]
    work = os.path.join(args.out, row["id"])
    source = os.path.join(work, "src")
    os.makedirs(os.path.join(source, "rtl"), exist_ok=True)
    original = os.path.join(ROOT, "rtl", row["file"])
    with open(original) as handle:
        text = handle.read()
    copy = os.path.join(source, "rtl", row["file"])
    with open(copy, "w") as handle:
        handle.write(text)
    if not mutants.plant(row, source):
        sys.exit("%s: line not found" % row["id"])

    module = row["file"][: -len(".v")]
    with open(copy) as handle:
        planted = handle.read()
    if planted == text:
        sys.exit("%s: fault not planted" % row["id"])
    if module.startswith(("olv_rpl", "olv_mtl")) and row["id"] not in RPL_MITER:
        sys.exit(prove_eqy(row, work, original, copy, module, args.jobs))
    with open(os.path.join(work, "mutant.v"), "w") as handle:
        handle.write(re.sub(r"\bmodule %s\b" % module, "module %s_mutant" % module, planted, count=1))

    params = ""
    if "parameter LANE_W" in text:
        params = "#(.LANE_W(LANE_W))"
    elif "parameter NUM_VC" in text:
        params = "#(.NUM_VC(NUM_VC))"
    with open(os.path.join(work, "miter.v"), "w") as handle:
        handle.write(miter(module, params, ports(text, module), QUALIFIED.get(row["id"], {}), ASSUMED.get(row["id"])))

    result = subprocess.run(["sby", "-f", "-d", os.path.join(work, "sby"), row["id"] + ".sby"], cwd=HERE)
    sys.exit(result.returncode)


if __name__ == "__main__":
    main()
