import re
from pathlib import Path

from regs_header import Registers

CHAPTER = Path(__file__).resolve().parents[3] / "doc" / "registers.rst"
OFFSET = re.compile(r"^(0x[0-9A-F]{4})(?: \+ (0x[0-9A-F]+|\d+) × ([a-z]))?$")
NAME = re.compile(r"^``(\w+)(?:\(([a-z])\))?``$")


def register_map():
    rows = []
    inside = False
    row = None
    for line in CHAPTER.read_text().splitlines():
        if line.startswith(".. list-table::"):
            inside = line.strip().endswith("Register map")
            continue
        if not inside:
            continue
        if line.startswith("   * - "):
            row = [line[7:].strip()]
            rows.append(row)
        elif line.startswith("     - "):
            row.append(line[7:].strip())
        elif line and not line.startswith("   :"):
            inside = False
    assert rows and rows[0][:2] == ["Offset", "Name"], "register map table not found"
    return rows[1:]


def test_chapter_matches_header():
    regs = Registers()
    rows = register_map()
    assert len(rows) == len(set(row[1] for row in rows)) >= 30
    seen = set()
    for offset_text, name_text, *_ in rows:
        offset = OFFSET.match(offset_text)
        name = NAME.match(name_text)
        assert offset and name, f"unparsed row {offset_text} {name_text}"
        assert (offset[3] is None) == (name[2] is None), f"index mismatch in {name_text}"
        base = int(offset[1], 16)
        if name[2] is None:
            assert regs.constants[name[1]] == base, name[1]
        else:
            assert offset[3] == name[2], name_text
            assert regs.indexed[name[1]] == (base, int(offset[2], 0)), name[1]
        seen.add(name[1])
    # every register offset in the header is documented
    fields = re.compile(r"_(SHIFT|MASK|VALUE|RESET|ALL|VALID|INIT_DONE|TRIGGER|DOUBLE)$|^ERR_(?!INFO$|ADDR)")
    offsets = {name for name in regs.constants if not fields.search(name)} | set(regs.indexed)
    assert offsets == seen, f"header only: {sorted(offsets - seen)}, chapter only: {sorted(seen - offsets)}"
