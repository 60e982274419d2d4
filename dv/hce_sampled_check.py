"""Build check: no `$sampled` shadow variable of the Verilator model is larger than LIMIT_BYTES.

A concurrent assertion copies every variable it reads into a `__Vsampled_*` member of the
model at every evaluation (several per clock cycle): one that reads a large array (a scoreboard
table in a checker, say) costs the simulation a copy of the whole array each time. The bound
checkers therefore read large tables in clocked blocks and give their assertions a one-bit
result. hce_sim.build() calls check() after Verilator has written the model's headers, and the
build fails with the offending members named.
"""

from pathlib import Path
import re

LIMIT_BYTES = 4096

_MEMBER_RE = re.compile(r"^[ \t]*(?P<type>[A-Za-z_][^;\n]*?)[ \t]+(?P<name>__Vsampled_\w+)[ \t]*;",
                        re.M)
_COMMENT_RE = re.compile(r"/\*.*?\*/")
_SCALAR_BYTES = {"CData": 1, "SData": 2, "IData": 4, "EData": 4, "QData": 8}


def _type_bytes(text):
    """Size in bytes of a Verilator member type, e.g. VlUnpacked<VlWide<3>, 16>."""
    text = text.strip()
    if text in _SCALAR_BYTES:
        return _SCALAR_BYTES[text]
    match = re.fullmatch(r"VlWide<\s*(\d+)\s*>", text)
    if match:
        return 4 * int(match.group(1))
    match = re.fullmatch(r"VlUnpacked<(.*),\s*(\d+)\s*>", text)
    if match:
        return _type_bytes(match.group(1)) * int(match.group(2))
    raise AssertionError(f"sampled-variable check: unknown Verilator type '{text}'")


def check(build_dir, limit=LIMIT_BYTES):
    """Raise AssertionError naming every `__Vsampled_*` member over `limit` bytes in the
    model headers of `build_dir`; also when no model header is there to read."""
    headers = sorted(Path(build_dir).glob("Vtop*.h"))
    if not headers:
        raise AssertionError(f"sampled-variable check: no Verilator header in {build_dir}")
    large = []
    for header in headers:
        for match in _MEMBER_RE.finditer(header.read_text(errors="replace")):
            size = _type_bytes(_COMMENT_RE.sub("", match.group("type")))
            if size > limit:
                large.append(f"  {match.group('name')}: {size:,} bytes ({header.name})")
    if large:
        raise AssertionError(
            f"{build_dir}: $sampled shadow copies over {limit:,} bytes, copied at every "
            "evaluation: a concurrent assertion reads a large array or vector; look it up in "
            "a clocked block and give the assertion a one-bit result:\n" + "\n".join(large))
