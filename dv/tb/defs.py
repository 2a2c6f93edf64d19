import pathlib
import re

RTL_DIR = pathlib.Path(__file__).resolve().parents[2] / "rtl"
DEFS_FILE = RTL_DIR / "rfa_defs.vh"
WIDTHS_FILE = RTL_DIR / "rfa_widths.vh"

_DECL = re.compile(
    r"^\s*localparam\s+(?:integer\s+|\[\s*\d+\s*:\s*0\s*\]\s*)?(\w+)\s*=\s*([^;]+);\s*$"
)
_MACRO = re.compile(r"^\s*`define\s+(\w+)\s+(\d+)\s*$")
_GUARD = re.compile(r"^\s*`(ifndef|define|endif|include)\b")
_SIZED = re.compile(r"^(\d+)?'([bdhBDH])([0-9a-fA-F_]+)$")


def _value(text, known):
    text = text.strip()
    sized = _SIZED.match(text)
    if sized:
        base = {"b": 2, "d": 10, "h": 16}[sized.group(2).lower()]
        return int(sized.group(3).replace("_", ""), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    if text in known:
        return known[text]
    if text.startswith("`") and text[1:] in _MACROS:
        return _MACROS[text[1:]]
    raise ValueError(f"{DEFS_FILE.name}: cannot evaluate localparam value {text!r}")


def parse_macros(path=WIDTHS_FILE):
    macros = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code = line.split("//")[0]
        if not code.strip():
            continue
        match = _MACRO.match(code)
        if match:
            macros[match.group(1)] = int(match.group(2))
        elif not _GUARD.match(code):
            raise ValueError(f"{path.name}:{number}: unparsed line {line!r}")
    return macros


_MACROS = parse_macros()


def parse(path=DEFS_FILE):
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        code = line.split("//")[0]
        if not code.strip() or code.strip().startswith("`include"):
            continue
        match = _DECL.match(code)
        if not match:
            raise ValueError(f"{path.name}:{number}: unparsed line {line!r}")
        values[match.group(1)] = _value(match.group(2), values)
    return values


class _Defs:
    def __init__(self, values):
        self._values = values
        for name, value in values.items():
            setattr(self, name, value)
            if name.startswith("RFA_"):
                setattr(self, name[4:], value)

    def prefixed(self, prefix):
        """Names and values of every localparam that starts with prefix (without RFA_)."""
        return {
            name[4 + len(prefix):]: value
            for name, value in self._values.items()
            if name.startswith("RFA_" + prefix)
        }


D = _Defs(parse())

OPCODES = {name: value for name, value in D.prefixed("OP_").items()}
OPCODE_NAMES = {value: name for name, value in OPCODES.items()}
STATUS_NAMES = {value: name for name, value in D.prefixed("ST_").items()}
