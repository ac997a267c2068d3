import re

RANGES = {"S": range(4), "P": range(2), "K": range(2), "T": range(2)}
ACCESS = ("RW", "RO", "W", "W1C", "RC")
FIELD = re.compile(r"\[(\d+)(?::(\d+))?\]")


class SpecError(Exception):
    pass


# TABLE READING


def section(text, title):
    lines = text.splitlines()
    for i, ln in enumerate(lines[:-1]):
        if ln.strip() == title and re.fullmatch(r"[-~=^]{3,}", lines[i + 1].strip()):
            return lines[i + 2:]
    raise SpecError(f"no section {title!r}")


def simple_table(lines):
    """Rows of the first RST simple table in lines, continuation lines joined."""
    rules = [i for i, ln in enumerate(lines) if re.fullmatch(r"=+( +=+)+", ln.rstrip())]
    if len(rules) < 3:
        raise SpecError("no simple table")
    spans = [m.span() for m in re.finditer(r"=+", lines[rules[0]])]
    rows = []
    for ln in lines[rules[1] + 1:rules[2]]:
        if not ln.strip():
            continue
        cells = [ln[a:(spans[k + 1][0] if k + 1 < len(spans) else len(ln))].strip()
                 for k, (a, _) in enumerate(spans)]
        if ln[:spans[0][1]].strip():
            rows.append(cells)
        elif rows:
            for k, cell in enumerate(cells):
                if cell:
                    rows[-1][k] = (rows[-1][k] + " " + cell).strip()
        else:
            raise SpecError(f"continuation before the first row: {ln.strip()}")
    return rows


def literal(cell):
    m = re.fullmatch(r"``([^`]+)``", cell)
    if not m:
        raise SpecError(f"expected a literal, got {cell!r}")
    return m.group(1)


# FIELDS


def field_mask(fields):
    """Mask of the listed bit fields; a row without a bit field is a full word."""
    hits = FIELD.findall(fields)
    if not hits:
        return 0xFFFFFFFF, []
    mask, out = 0, []
    for hi, lo in hits:
        hi = int(hi)
        lo = hi if lo == "" else int(lo)
        if lo > hi or hi > 31:
            raise SpecError(f"bad field [{hi}:{lo}] in {fields!r}")
        bits = ((1 << (hi - lo + 1)) - 1) << lo
        if mask & bits:
            raise SpecError(f"overlapping fields in {fields!r}")
        mask |= bits
        out.append((hi, lo))
    return mask, out


def value(text, cfg):
    text = text.strip()
    if text in ("FRAME_SLOTS", "N_CHAIN"):
        return cfg[text.lower()]
    return int(text, 0)


def field_range(fields, cfg):
    m = re.search(r"(\w+) to (\w+)", fields)
    if m:
        return value(m.group(1), cfg), value(m.group(2), cfg)
    m = re.search(r"at most (\w+)", fields)
    if m:
        return 0, value(m.group(1), cfg)
    return None


def build_word(cfg):
    return (cfg["n_chain"] & 0xF) | ((cfg["frame_slots"] & 0x3F) << 4) | (cfg["cfr_en"] << 16) \
        | (cfg["fifth_en"] << 17) | (cfg["farrow_en"] << 18)


# REGISTERS


def index_counts(fields, cfg):
    m = re.search(r"i = 0\.\.(\d+)", fields)
    if m:
        return range(int(m.group(1)) + 1)
    if "i below FRAME_SLOTS" in fields:
        return range(cfg["frame_slots"])
    return None


def expand(offset, name, fields, cfg):
    """(offset, name, index dict) for every instance of an indexed row."""
    terms = offset.split("+")
    base = int(terms[0], 16)
    steps = []
    for t in terms[1:]:
        m = re.fullmatch(r"(\d*)([SPKTi])", t)
        if not m:
            raise SpecError(f"offset term {t!r} of {name} not understood")
        steps.append((int(m.group(1) or 1), m.group(2)))
    letters = [v for _, v in steps]
    for v in re.findall(r"\[([SPKTi])\]", name):
        if v not in letters:
            raise SpecError(f"{name}: index {v} has no offset term")
    out = [(base, {})]
    for step, v in steps:
        rng = index_counts(fields, cfg) if v == "i" else RANGES[v]
        if rng is None:
            raise SpecError(f"{name}: no range for index i")
        out = [(o + step * k, dict(ix, **{v: k})) for o, ix in out for k in rng]
    return out


def instance_name(name, ix):
    return re.sub(r"\[([SPKTi])\]", lambda m: f"[{ix[m.group(1)]}]", name)


def rows(text, title, cfg, window):
    regs = []
    mask = bits = None
    for off_cell, name_cell, access, reset, fields in simple_table(section(text, title)):
        off = literal(off_cell)
        name = literal(name_cell)
        if access not in ACCESS:
            raise SpecError(f"{name}: access {access!r} not understood")
        if fields == "same fields":
            if mask is None:
                raise SpecError(f"{name}: same fields as no row")
        else:
            mask, bits = field_mask(fields)
        double = "low word then bits" in fields
        m = re.search(r"bits (\d+):32", fields)
        for o, ix in expand(off, name, fields, cfg):
            if reset == "\\-":
                rst = None
            elif reset == "build":
                rst = build_word(cfg)
            else:
                rst = value(reset.strip("`"), cfg)
            fifth = ix.get("S", 0) >= 2 or ix.get("P", 0) == 1 or name == "NCO5_FREQ"
            r = dict(window=window, off=o, name=instance_name(name, ix), base=name, index=ix, access=access,
                     reset=rst, mask=mask, bits=bits, range=field_range(fields, cfg), fifth=fifth,
                     cfr=name.startswith("CFR_"), coef=name.startswith("COEF"), fields=fields)
            if double:
                if not m:
                    raise SpecError(f"{name}: high word width not stated")
                regs.append(dict(r, name=r["name"] + ".lo"))
                regs.append(dict(r, off=o + 4, name=r["name"] + ".hi", mask=(1 << (int(m.group(1)) - 31)) - 1,
                                 bits=[(int(m.group(1)) - 32, 0)]))
            else:
                regs.append(r)
    seen = {}
    for r in regs:
        if r["off"] in seen:
            raise SpecError(f"{r['name']} and {seen[r['off']]} share offset {r['off']:#x}")
        if r["off"] % 4 or not 0 <= r["off"] < 0x1000:
            raise SpecError(f"{r['name']}: offset {r['off']:#x} outside the window")
        seen[r["off"]] = r["name"]
    return regs


def register_map(text, cfg):
    """Every register word of the global and chain windows, as the specification states it."""
    return rows(text, "Global window", cfg, "global") + rows(text, "Chain window", cfg, "chain")


def outcomes(text):
    out = {}
    for name, code, counted, _ in simple_table(section(text, "Outcomes")):
        if counted not in ("yes", "no"):
            raise SpecError(f"outcome {name}: counted {counted!r}")
        out[literal(name)] = (int(code), counted == "yes")
    return out


def read_spec(path, cfg):
    with open(path) as f:
        text = f.read()
    return register_map(text, cfg), outcomes(text)
