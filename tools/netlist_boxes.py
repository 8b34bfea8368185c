#!/usr/bin/env python3
"""Split the kept modules of a gatesyn netlist off its top, for a boxed equivalence check.

netlist_boxes.py NETLIST TOP_OUT MODULE_DIR NAME..

gatesyn writes a kept module once per set of its inputs that it optimised
apart, as NAME, NAME$1 and so on. TOP_OUT gets the netlist without the
definitions of any of them, with every instance of a variant turned into an
instance of NAME, so the module is a black box of one name throughout.
MODULE_DIR gets each variant alone as NAME__K.v, renamed to NAME, to be
proved against the RTL module by itself. The names of the files written are
printed, one a line.
"""

import re
import sys
from pathlib import Path


def main():
    if len(sys.argv) < 5:
        print(__doc__.strip().split("\n\n")[1], file=sys.stderr)
        return 2
    netlist = Path(sys.argv[1]).read_text()
    top_out = Path(sys.argv[2])
    module_dir = Path(sys.argv[3])
    names = sys.argv[4:]
    module_dir.mkdir(parents=True, exist_ok=True)

    variant = re.compile(r"(%s)(\$\d+)?$" % "|".join(re.escape(name) for name in names))
    kept = []
    found = {}
    current = None
    body = []
    for line in netlist.split("\n"):
        header = re.match(r"module (\S+?)\s*\(", line)
        if current is None and header and variant.match(header.group(1)):
            current = header.group(1)
            body = [line]
            continue
        if current is not None:
            body.append(line)
            if line.startswith("endmodule"):
                name = variant.match(current).group(1)
                found.setdefault(name, []).append((current, body))
                current = None
            continue
        kept.append(line)
    if current is not None:
        print("module %s has no endmodule" % current, file=sys.stderr)
        return 1
    missing = [name for name in names if name not in found]
    if missing:
        print("no module %s in the netlist" % ", ".join(missing), file=sys.stderr)
        return 1

    top = "\n".join(kept)
    for name, variants in found.items():
        for index, (module, body) in enumerate(variants):
            if module != name:
                top, count = re.subn(r"^(\s*)%s(\s)" % re.escape(module), r"\g<1>%s\g<2>" % name, top,
                                     flags=re.M)
                if count == 0:
                    print("variant %s is defined but never instantiated" % module, file=sys.stderr)
                    return 1
            text = "\n".join(body)
            text = text.replace("module %s" % module, "module %s" % name, 1)
            path = module_dir / ("%s__%d.v" % (name, index))
            path.write_text(text + "\n")
            print(path)
    leftover = [module for module in re.findall(r"^\s*(\S+\$\d+)\s", top, flags=re.M) if variant.match(module)]
    if leftover:
        print("instances of %s left in the top" % ", ".join(sorted(set(leftover))), file=sys.stderr)
        return 1
    top_out.write_text(top)
    print(top_out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
