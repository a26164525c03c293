import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "alq_regs.h"

CONSTANT = re.compile(r"#define\s+ALQ_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*$")
INDEXED = re.compile(
    r"#define\s+ALQ_(\w+)\((\w)\)\s+\((0x[0-9A-Fa-f]+|\d+)u\s*\+\s*(0x[0-9A-Fa-f]+|\d+)u\s*\*\s*\(\2\)\)\s*$"
)
SKIPPED = re.compile(r"\s*$|\s*/\*.*\*/\s*$|#ifndef\s|#define\s+ALQ_REGS_H\s*$|#endif")


class Registers:
    """Offsets and fields read from the C register header; every line must parse."""

    def __init__(self, path=HEADER):
        self.constants = {}
        self.indexed = {}
        for number, line in enumerate(Path(path).read_text().splitlines(), 1):
            if match := CONSTANT.match(line):
                self.constants[match[1]] = int(match[2], 0)
            elif match := INDEXED.match(line):
                self.indexed[match[1]] = (int(match[3], 0), int(match[4], 0))
            elif not SKIPPED.match(line):
                raise ValueError(f"{path}:{number}: unparsed line: {line}")

    def __getattr__(self, name):
        try:
            return self.constants[name]
        except KeyError:
            raise AttributeError(name) from None

    def at(self, name, index):
        base, stride = self.indexed[name]
        return base + stride * index
