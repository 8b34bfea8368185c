#!/usr/bin/env python3
"""Draw RTL lines for planted faults and append them to the mutant table."""

import argparse
import os
import re
import subprocess
import sys

from run import TABLE, read_table

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

# unit files by kind, and the test that each unit's faults are run against
CONTROL_FILES = {
    "olv_lpm_regs.v": "unit:regs",
    "olv_lpm_counters.v": "unit:regs",
    "olv_lpm_activity.v": "unit:activity",
    "olv_lpm_power.v": "test_retrain",
    "olv_lpm_power_l1.v": "test_l1",
    "olv_lpm_retrain.v": "test_training",
    "olv_lpm_width.v": "test_width",
}
DATA_FILES = {
    "olv_lpm_tx.v": "test_width",
    "olv_lpm_rx.v": "unit:rx",
    "olv_lpm_rx_lane.v": "unit:rx",
    "olv_lpm_rx_deskew.v": "unit:rx",
    "olv_lpm_rx_decode.v": "unit:rx",
    "olv_lpm_rx_flit.v": "unit:rx",
}

# Olivares-RPL, each unit against its own bench
RPL_CONTROL_FILES = {
    "olv_rpl_link.v": "unit:rpl_link",
    "olv_rpl_replay.v": "unit:rpl_txr",
    "olv_rpl_seq.v": "unit:rpl_seq",
    "olv_rpl_regs.v": "unit:rpl_regs",
}
RPL_DATA_FILES = {
    "olv_rpl_tx.v": "unit:rpl_txr",
    "olv_rpl_rx.v": "unit:rpl_rx",
    "olv_rpl_rxbuf.v": "unit:rpl_rxbuf",
    "olv_rpl_crc.v": "unit:rpl_crc",
}
# Olivares-MTL: the requester, register file and hazard table are control,
# the packer, receive unit and completer the data path. The requester and
# the packer carry the widest share.
MTL_CONTROL_FILES = {
    "olv_mtl_regs.v": "test_mtl_errors",
    "olv_mtl_req.v": "unit:mtl_req",
    "olv_mtl_hazard.v": "unit:mtl_cpl",
}
MTL_DATA_FILES = {
    "olv_mtl_tx.v": "unit:mtl_tx",
    "olv_mtl_rx.v": "unit:mtl_rx",
    "olv_mtl_cpl.v": "unit:mtl_cpl",
}
BLOCK_FILES = {
    "lpm": (CONTROL_FILES, DATA_FILES),
    "rpl": (RPL_CONTROL_FILES, RPL_DATA_FILES),
    "mtl": (MTL_CONTROL_FILES, MTL_DATA_FILES),
}

# fault operators, tried in order from a position that rotates per row
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"~(?![&|^])", ""),
    (r"!(?!=)", ""),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"(?<=\s)>=(?=\s)", ">"),
]

SKIP = re.compile(
    r"^\s*(//|`|\*|input|output|inout|wire|reg|integer|localparam|parameter|module|endmodule|"
    r"begin|end\b|else\s*$|default|always|initial|generate|endgenerate|genvar|function|endfunction|for\b|if \(!rst_n\)|\)|\.|$)"
)


def candidate_lines(files, taken_text=frozenset()):
    lines = []
    for name in sorted(files):
        path = os.path.join(ROOT, "rtl", name)
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if SKIP.match(text) or "!==" in text or "===" in text:
                    continue
                if (name, text.split("//")[0].strip()) in taken_text:
                    continue
                if any(re.search(pattern, text.split("//")[0]) for pattern, _ in OPERATORS):
                    lines.append("%s:%d" % (name, number))
    return lines


def shuffle_pick(lines, count):
    result = subprocess.run(
        ["shuf", "-n", str(count)], input="\n".join(lines) + "\n", capture_output=True, text=True, check=True
    )
    return result.stdout.split()


def mutate(text, start):
    code = text.split("//")[0].rstrip()
    for step in range(len(OPERATORS)):
        pattern, new = OPERATORS[(start + step) % len(OPERATORS)]
        match = re.search(pattern, code)
        if match:
            return code.strip(), (code[: match.start()] + new + code[match.end() :]).strip()
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--control", type=int, default=15, help="rows from the control units")
    parser.add_argument("--data", type=int, default=15, help="rows from the data-path units")
    parser.add_argument("--block", choices=sorted(BLOCK_FILES), default="lpm")
    parser.add_argument("--unit", help="draw from this RTL file of the block only, when its tests first pass")
    args = parser.parse_args()
    control_files, data_files = BLOCK_FILES[args.block]
    if args.unit:
        if args.unit not in control_files and args.unit not in data_files:
            parser.error("%s is no unit file of block %s" % (args.unit, args.block))
        control_files = {name: test for name, test in control_files.items() if name == args.unit}
        data_files = {name: test for name, test in data_files.items() if name == args.unit}

    rows = read_table() if os.path.exists(TABLE) else []
    # A row's line is known by its number and by its text, because an edit
    # above it moves the number and the run plants by text as well.
    taken = {(row["file"], str(row["line"])) for row in rows}
    taken_text = frozenset((row["file"], row["old"]) for row in rows)
    new_rows = []
    for files, count in ((control_files, args.control), (data_files, args.data)):
        pool = [line for line in candidate_lines(files, taken_text) if tuple(line.split(":")) not in taken]
        for place in shuffle_pick(pool, count):
            name, number = place.split(":")
            with open(os.path.join(ROOT, "rtl", name)) as handle:
                text = handle.read().split("\n")[int(number) - 1]
            fault = mutate(text, len(rows) + len(new_rows))
            if fault is None:
                continue
            test = files[name]
            new_rows.append([name, number, fault[0], fault[1], test])

    header = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if header:
            handle.write("# Deliberate test bugs: planted one-line faults, each applied to a copy of the RTL\n")
            handle.write("# and run against the named test. Rows are only ever added.\n")
            handle.write("# id\tfile\tline\told text\tnew text\ttest\n")
        for index, row in enumerate(new_rows, len(rows) + 1):
            handle.write("m%02d\t%s\n" % (index, "\t".join(row)))
    print("added %d rows to %s" % (len(new_rows), os.path.relpath(TABLE, ROOT)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
