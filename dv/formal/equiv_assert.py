#!/usr/bin/env python3
import re
import sys


def main():
    """equiv_assert.py FILE MODULE: makes the $equiv cells of MODULE in an RTLIL file one assertion.

    Every matched point passes the first design's value to the logic it
    drives, and one $assert checks that the second design's points equal the
    first's. sby records a status for every assertion, and with one a bit
    (over 40,000 in the pick proof) it was still recording them four minutes
    after the solvers had finished.
    """
    path, module = sys.argv[1], sys.argv[2]
    with open(path) as handle:
        lines = handle.read().splitlines()

    out, first, second = [], [], []
    inside, cell = False, None
    for line in lines:
        text = line.strip()
        if text == f"module \\{module}":
            inside = True
        if inside and cell is None and text.startswith("cell $equiv "):
            while out and out[-1].strip().startswith("attribute "):
                out.pop()
            cell = {}
            continue
        if cell is not None:
            if text == "end":
                if set(cell) != {"A", "B", "Y"}:
                    sys.exit(f"equiv_assert.py: unexpected $equiv cell ports {sorted(cell)}")
                out.append(f"  connect {cell['Y']} {cell['A']}")
                first.append(cell["A"])
                second.append(cell["B"])
                cell = None
                continue
            match = re.fullmatch(r"connect \\([ABY]) (.+)", text)
            if not match:
                sys.exit(f"equiv_assert.py: unexpected line in an $equiv cell: {text}")
            cell[match.group(1)] = match.group(2)
            continue
        if inside and text == "end" and not line.startswith(" "):
            if not first:
                sys.exit(f"equiv_assert.py: no $equiv cell in module {module}")
            width = len(first)
            out += [
                f"  wire width {width} \\matched_first",
                f"  wire width {width} \\matched_second",
                "  wire \\matched_equal",
                f"  connect \\matched_first {{ {' '.join(reversed(first))} }}",
                f"  connect \\matched_second {{ {' '.join(reversed(second))} }}",
                "  cell $eq $matched_compare",
                "    parameter \\A_SIGNED 0",
                "    parameter \\B_SIGNED 0",
                f"    parameter \\A_WIDTH {width}",
                f"    parameter \\B_WIDTH {width}",
                "    parameter \\Y_WIDTH 1",
                "    connect \\A \\matched_first",
                "    connect \\B \\matched_second",
                "    connect \\Y \\matched_equal",
                "  end",
                "  attribute \\keep 1",
                "  cell $assert \\matched_points",
                "    connect \\A \\matched_equal",
                "    connect \\EN 1'1",
                "  end",
            ]
            inside = False
            print(f"equiv_assert.py: {width} matched bits of {module} in one assertion")
        out.append(line)

    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
