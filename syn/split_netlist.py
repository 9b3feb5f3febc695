#!/usr/bin/env python3
"""Split a hierarchical gate netlist into one file per module."""

import argparse
import pathlib
import re
import sys

MODULE_START = re.compile(r"^module\s+([A-Za-z_][\w$]*)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("out", type=pathlib.Path)
    parser.add_argument("modules", nargs="+")
    args = parser.parse_args()

    # Collect the text of each module
    texts = {}
    name = None
    lines = []
    with args.netlist.open() as handle:
        for line in handle:
            if name is None:
                match = MODULE_START.match(line)
                if match:
                    name = match.group(1)
                    lines = [line]
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                texts[name] = "".join(lines)
                name = None

    # Write the modules asked for, each alone
    args.out.mkdir(parents=True, exist_ok=True)
    missing = [module for module in args.modules if module not in texts]
    if missing:
        print(f"split: {args.netlist} lacks {', '.join(missing)}", file=sys.stderr)
        return 1
    for module in args.modules:
        path = args.out / f"{module}.v"
        path.write_text(texts[module])
        print(f"split: {module} to {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
