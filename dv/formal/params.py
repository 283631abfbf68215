#!/usr/bin/env python3
import re
import sys


def main():
    """params.py FILE NAME=VALUE ...: sets each localparam NAME of FILE, a copy of a package."""
    path = sys.argv[1]
    with open(path) as handle:
        text = handle.read()
    for item in sys.argv[2:]:
        name, value = item.split("=", 1)
        pattern = re.compile(r"(localparam\s+int\s+%s\s*=\s*)[^;]+;" % re.escape(name))
        text, count = pattern.subn(lambda match: match.group(1) + value + ";", text)
        if count != 1:
            sys.exit("params.py: %s found %d times in %s" % (name, count, path))
        print("%s = %s" % (name, value))
    with open(path, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
