import re
from pathlib import Path
from types import SimpleNamespace

PACKAGE_PATH = Path(__file__).resolve().parents[2] / "rtl" / "alq_pkg.sv"


class Layout:
    """Packed struct: the first field is the most significant."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = []
        offset = sum(width if isinstance(width, int) else width.width for _, width in fields)
        self.width = offset
        for field_name, kind in fields:
            width = kind if isinstance(kind, int) else kind.width
            offset -= width
            self.fields.append((field_name, kind, offset, width))

    def pack(self, value=None, **overrides) -> int:
        items = dict(vars(value)) if isinstance(value, SimpleNamespace) else dict(value or {})
        items.update(overrides)
        packed = 0
        for field_name, kind, offset, width in self.fields:
            item = items.get(field_name, 0)
            if isinstance(kind, Layout) and not isinstance(item, int):
                item = kind.pack(item)
            packed |= (int(item) & ((1 << width) - 1)) << offset
        return packed

    def unpack(self, packed: int) -> SimpleNamespace:
        items = {}
        for field_name, kind, offset, width in self.fields:
            item = (packed >> offset) & ((1 << width) - 1)
            items[field_name] = kind.unpack(item) if isinstance(kind, Layout) else item
        return SimpleNamespace(**items)


class Package:
    def __init__(self, path=PACKAGE_PATH):
        text = Path(path).read_text()
        text = re.sub(r"//[^\n]*", "", text)
        text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
        self.params = {}
        self.enums = {}
        self.types = {"logic": 1}
        self._parse(text)

    def __getattr__(self, name):
        for table in ("params", "enums", "types"):
            values = self.__dict__.get(table, {})
            if name in values:
                return values[name]
        raise AttributeError(name)

    def _eval(self, expression):
        def literal(match):
            base = {"b": 2, "d": 10, "h": 16, "o": 8}[match.group(1).lower()]
            return str(int(match.group(2).replace("_", ""), base))

        expression = re.sub(r"\d*'[sS]?([bdhoBDHO])([0-9a-fA-F_]+)", literal, expression)
        expression = re.sub(r"\$bits\((\w+)\)", lambda m: str(self._width(m.group(1))), expression)
        expression = re.sub(r"\b([A-Za-z_]\w*)\b", lambda m: str(self.params[m.group(1)]), expression)
        return int(eval(expression.replace("/", "//"), {"__builtins__": {}}))

    def _width(self, name):
        kind = self.types[name]
        return kind if isinstance(kind, int) else kind.width

    def _dims(self, text):
        width = 1
        for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", text or ""):
            width *= abs(self._eval(high) - self._eval(low)) + 1
        return width

    def _parse(self, text):
        position = 0
        pattern = re.compile(r"\blocalparam\b|\btypedef\b|\bfunction\b")
        while True:
            match = pattern.search(text, position)
            if not match:
                return
            keyword = match.group(0)
            if keyword == "function":
                position = text.index("endfunction", match.end())
                continue
            if keyword == "localparam":
                end = text.index(";", match.end())
                statement = text[match.end():end]
                name, expression = re.match(r".*?(\w+)\s*=\s*(.+)$", statement, re.S).groups()
                try:
                    self.params[name] = self._eval(expression)
                except (KeyError, SyntaxError):
                    pass
                position = end + 1
                continue
            body_start = match.end()
            brace = text.find("{", body_start)
            semicolon = text.find(";", body_start)
            if brace != -1 and brace < semicolon:
                depth, index = 0, brace
                while True:
                    if text[index] == "{":
                        depth += 1
                    elif text[index] == "}":
                        depth -= 1
                        if depth == 0:
                            break
                    index += 1
                end = text.index(";", index)
                head = text[body_start:brace]
                body = text[brace + 1:index]
                name = text[index + 1:end].strip()
                if "enum" in head:
                    self.types[name] = self._dims(head)
                    for item in body.split(","):
                        label, value = [part.strip() for part in item.split("=")]
                        self.enums[label] = self._eval(value)
                else:
                    fields = []
                    for line in body.split(";"):
                        line = line.strip()
                        if not line:
                            continue
                        found = re.match(r"(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+)$", line)
                        base, dims, field_name = found.groups()
                        kind = self.types[base]
                        if dims.strip():
                            width = (kind if isinstance(kind, int) else kind.width) * self._dims(dims)
                            fields.append((field_name, width))
                        else:
                            fields.append((field_name, kind))
                    self.types[name] = Layout(name, fields)
                position = end + 1
            else:
                statement = text[body_start:semicolon]
                found = re.match(r"\s*(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+)\s*$", statement)
                base, dims, name = found.groups()
                base_width = self._width(base)
                self.types[name] = base_width * self._dims(dims)
                position = semicolon + 1


PKG = Package()
